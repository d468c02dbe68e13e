-- Buffer manager cycle by cycle

const
  SLOTS: 4;
  CODEWORDS: 4;
  SOFT_SETS: 1;
  SOFT_READS: 1;

  -- Arbiter switches
  -- make model sets these in copies of the model.
  INGEST_HIGH: true;
  PRIORITY_HOLD: true;
  SOFT_FIRST: true;
  OFFER_HOLD: true;

type
  slot_t: 0..SLOTS-1;
  pick_t: 0..SLOTS;
  codeword_t: 0..CODEWORDS-1;
  next_t: 0..CODEWORDS;
  position_t: 0..SLOTS-1;
  count_t: 0..SLOTS;
  ing_count_t: 0..2;
  holders_t: 0..8;
  sets_t: 0..SOFT_SETS;
  reads_t: 0..SOFT_READS;

  owner_t: enum { OWN_FREE, OWN_ING, OWN_WAIT, OWN_BFD_RX, OWN_BFD_DEC, OWN_OUTQ, OWN_OUT };
  sws_t: enum { SWS_FREE, SWS_BUILD, SWS_DECODE, SWS_OUTPUT, SWS_READBACK };

  -- Beat that ingest expects next on the stream. A codeword has its kind
  -- from its first beat here, so ingest asks for a slot from a register with
  -- that beat, and the fourth beat waits until the slot is held. A grant in
  -- the first cycle that tkn_cbm can decide it costs no wait, as in the RTL,
  -- whose first column block leaves two cycles more.
  phase_t: enum { STREAM_IDLE, STREAM_SECOND, STREAM_THIRD, STREAM_FOURTH,
                  STREAM_BODY };

  -- A codeword with an unknown tag, an index outside the mask or an index
  -- already delivered takes a slot like a hard one and is discarded at its
  -- end, so a hard codeword cut at its last beat stands for it.
  class_t: enum { HARD, SOFT };

  -- Beat of the cycle. FIRST_CUT is a codeword whose first beat carries
  -- TLAST. MIDDLE is its second or third beat and MIDDLE_CUT ends there,
  -- FOURTH_CUT ends at the fourth beat and LAST_CUT later.
  beat_t: enum { NO_BEAT, FIRST_HARD, FIRST_SOFT, FIRST_CUT,
                 MIDDLE, MIDDLE_CUT, FOURTH, FOURTH_CUT, LAST_GOOD, LAST_CUT };
  done_t: enum { NO_DONE, DONE_CLEAN, DONE_DECODE };
  free_t: enum { NO_FREE, FREE_PLAIN, FREE_RB };

  holder_t: record
    slot: slot_t;
    codeword: codeword_t;
  end;

  queue_t: record
    items: array[position_t] of holder_t;
    count: count_t;
  end;

var
  -- tkn_cbm
  owner: array[slot_t] of owner_t;
  slot_data: array[slot_t] of codeword_t;
  ing_count: ing_count_t;
  ing_head: slot_t;
  ing_tail: slot_t;
  waiting: queue_t;
  dec_busy: boolean;
  rx: holder_t;
  dec_slot: slot_t;
  output_queue: queue_t;
  out_busy: boolean;
  out_holder: holder_t;
  offer: boolean;
  offer_soft: boolean;
  offer_slot: slot_t;
  sws: sws_t;
  sws_held: boolean;
  grant_q: boolean;

  -- tkn_ing
  phase: phase_t;
  receive_class: class_t;
  receive_codeword: codeword_t;
  ing_slot: boolean;
  ing_req: boolean;
  ended_valid: boolean;
  ended_codeword: codeword_t;
  next_codeword: next_t;

  -- Soft side: the sequencer's grant request, its soft reads and their end,
  -- a release, a conversion, the decode and the read-back
  sets_left: sets_t;
  rrs_valid: boolean;
  reads_left: reads_t;
  centre: boolean;
  read_out: boolean;
  read_sent: boolean;
  read_ended: boolean;
  read_good: boolean;
  release: boolean;
  converting: boolean;

  -- Observers
  finished: array[codeword_t] of boolean;
  overtakes: 0..2;
  starved: 0..2;

-- Slot queues

procedure push(var q: queue_t; s: slot_t; c: codeword_t);
begin
  assert q.count < SLOTS "slot queue overflow";
  q.items[q.count].slot := s;
  q.items[q.count].codeword := c;
  q.count := q.count + 1;
end;

procedure pop(var q: queue_t);
begin
  for k: position_t do
    if k + 1 < q.count then
      q.items[k] := q.items[k + 1];
    endif;
  end;
  q.count := q.count - 1;
  undefine q.items[q.count];
end;

procedure finish(c: codeword_t);
begin
  assert !finished[c] "codeword finished twice";
  finished[c] := true;
end;

-- Priority encoders over the registered owners

function lowest_free(): pick_t;
begin
  for s: slot_t do
    if owner[s] = OWN_FREE then
      return s;
    endif;
  end;
  return SLOTS;
end;

function highest_free(): pick_t;
var
  pick: pick_t;
begin
  pick := SLOTS;
  for s: slot_t do
    if owner[s] = OWN_FREE then
      pick := s;
    endif;
  end;
  return pick;
end;

function free_count(): count_t;
var
  n: count_t;
begin
  n := 0;
  for s: slot_t do
    if owner[s] = OWN_FREE then
      n := n + 1;
    endif;
  end;
  return n;
end;

function priority_hold(): boolean;
begin
  return PRIORITY_HOLD & !dec_busy & waiting.count > 0 & free_count() <= 1;
end;

function ing_avail(): boolean;
begin
  return free_count() > 0 & !priority_hold();
end;

function need_slot(): boolean;
begin
  return phase = STREAM_FOURTH & receive_class != SOFT & !ing_slot;
end;

-- Beat taken by ingest, held only at a fourth beat whose slot is not yet
-- held. It depends on ingest's own registers alone.
function stream_ready(): boolean;
begin
  return !need_slot();
end;

function sws_pending(): boolean;
begin
  return sws = SWS_OUTPUT & !sws_held;
end;

-- Apply one owner change of the cycle, and stop on a second change of the
-- same slot, which the RTL would resolve silently by statement order
procedure hand(var touched: array[slot_t] of boolean; s: slot_t; o: owner_t);
begin
  assert !touched[s] "two owner changes of one slot in one cycle";
  touched[s] := true;
  owner[s] := o;
end;

procedure reset_state();
begin
  for s: slot_t do
    owner[s] := OWN_FREE;
    undefine slot_data[s];
  end;
  ing_count := 0;
  undefine ing_head;
  undefine ing_tail;
  waiting.count := 0;
  undefine waiting.items;
  dec_busy := false;
  undefine rx;
  undefine dec_slot;
  output_queue.count := 0;
  undefine output_queue.items;
  out_busy := false;
  undefine out_holder;
  offer := false;
  undefine offer_soft;
  undefine offer_slot;
  sws := SWS_FREE;
  sws_held := false;
  grant_q := false;

  phase := STREAM_IDLE;
  undefine receive_class;
  undefine receive_codeword;
  ing_slot := false;
  ing_req := false;
  ended_valid := false;
  undefine ended_codeword;
  next_codeword := 0;

  sets_left := SOFT_SETS;
  rrs_valid := false;
  reads_left := 0;
  centre := false;
  read_out := false;
  read_sent := false;
  read_ended := false;
  undefine read_good;
  release := false;
  converting := false;

  for c: codeword_t do
    finished[c] := false;
  end;
  overtakes := 0;
  starved := 0;
end;

startstate "reset"
begin
  reset_state();
end;

-- Soft side
-- One step per cycle: the sequencer raises its grant request, sends a soft
-- read, takes a read's response, or the builder, the decoder or the
-- read-back finishes. Release and conversion requests reach tkn_cbm one
-- cycle after the sequencer decides them.

function soft_step_enabled(): boolean;
begin
  return (sws = SWS_FREE & !rrs_valid & sets_left > 0) |
         (sws = SWS_BUILD & !release & !converting &
          ((!read_out & reads_left > 0) | (read_out & read_ended))) |
         (sws = SWS_BUILD & converting) |
         sws = SWS_DECODE | sws = SWS_READBACK;
end;

-- One clock cycle
-- Every decision is taken on the registers at the start of the cycle, as in
-- the RTL, and every register is written at its end.
ruleset beat: beat_t; done: done_t; decoder_done: boolean; out_ready: boolean;
        out_free: free_t; soft_step: boolean do
  rule "clock"
    -- Stream: a codeword starts when ingest is idle. Hard codewords are
    -- numbered, soft ones are the read the sequencer has out.
    (beat != FIRST_HARD & beat != FIRST_CUT |
     (phase = STREAM_IDLE & next_codeword < CODEWORDS)) &
    (beat != FIRST_SOFT | (phase = STREAM_IDLE & read_out & !read_sent)) &
    (beat != MIDDLE & beat != MIDDLE_CUT | phase = STREAM_SECOND | phase = STREAM_THIRD) &
    (beat != FOURTH & beat != FOURTH_CUT | phase = STREAM_FOURTH) &
    -- The fourth beat waits until its slot is held
    (beat = NO_BEAT | stream_ready()) &
    -- A good end of a hard codeword comes after the done of the one before
    (beat != LAST_GOOD | (phase = STREAM_BODY & (receive_class = SOFT | !ended_valid))) &
    (beat != LAST_CUT | phase = STREAM_BODY) &
    (done = NO_DONE | ended_valid) &
    (!decoder_done | dec_busy) &
    (out_free = NO_FREE | out_busy | sws_held) &
    (out_free != FREE_RB | sws_held) &
    (!soft_step | soft_step_enabled())
  ==>
  var
    touched: array[slot_t] of boolean;
    free_low: pick_t;
    free_high: pick_t;
    grant: pick_t;
    start: boolean;
    take: boolean;
    head_data: codeword_t;
    soft_offer: boolean;
    out_valid: boolean;
    hard_take: boolean;
    soft_take: boolean;
    pending_before: boolean;
    new_offer: boolean;
    sws0: sws_t;
    grant_q_seen: boolean;
  begin
    for s: slot_t do
      touched[s] := false;
    end;

    -- Arbitrate on the registered state
    free_low := lowest_free();
    free_high := highest_free();
    if INGEST_HIGH then
      grant := free_high;
    else
      grant := free_low;
    endif;
    start := !dec_busy & waiting.count > 0 & free_low < SLOTS;
    take := ing_req & !grant_q & ing_avail();
    pending_before := sws_pending();
    sws0 := sws;
    grant_q_seen := grant_q;

    -- Offer the working set ahead of the hard queue while output holds
    -- nothing; an offer not taken stays as it is
    if offer & OFFER_HOLD then
      soft_offer := offer_soft;
    elsif SOFT_FIRST then
      soft_offer := sws_pending();
    else
      soft_offer := sws_pending() & output_queue.count = 0;
    endif;
    out_valid := !out_busy & !sws_held &
                 (soft_offer ? sws_pending() : output_queue.count > 0);
    if offer then
      assert out_valid & soft_offer = offer_soft &
             (soft_offer | output_queue.items[0].slot = offer_slot)
             "output offer changed before it was taken";
    endif;
    hard_take := out_valid & out_ready & !soft_offer;
    soft_take := out_valid & out_ready & soft_offer;
    new_offer := out_valid & !out_ready;
    offer_soft := soft_offer;
    if new_offer & !soft_offer then
      offer_slot := output_queue.items[0].slot;
    else
      undefine offer_slot;
    endif;
    if !new_offer then
      undefine offer_soft;
    endif;
    offer := new_offer;

    -- Grant the highest free slot to a pending request. The slot is
    -- ingest's at the end of the cycle, and the grant follows from a register.
    if take then
      assert grant < SLOTS "ingest took a slot while none was free";
      hand(touched, grant, OWN_ING);
    endif;

    -- Route the ended codeword at its done
    if done != NO_DONE then
      assert ing_count > 0 & owner[ing_head] = OWN_ING "done without an ingest slot";
      slot_data[ing_head] := ended_codeword;
      if done = DONE_DECODE then
        hand(touched, ing_head, OWN_WAIT);
      else
        hand(touched, ing_head, OWN_OUTQ);
      endif;
    endif;

    -- Start the decoder on the oldest waiting codeword
    if start then
      assert !isundefined(slot_data[waiting.items[0].slot]) &
             slot_data[waiting.items[0].slot] = waiting.items[0].codeword
             "received slot holds another codeword";
      assert forall k: position_t do
               k = 0 | k >= waiting.count | waiting.items[k].codeword > waiting.items[0].codeword
             endforall "decoder took a later codeword first";
      hand(touched, waiting.items[0].slot, OWN_BFD_RX);
      hand(touched, free_low, OWN_BFD_DEC);
    endif;

    -- Free the received slot and queue the decision slot
    if decoder_done then
      assert !isundefined(slot_data[rx.slot]) "decoder received slot lost its data";
      hand(touched, rx.slot, OWN_FREE);
      hand(touched, dec_slot, OWN_OUTQ);
    endif;

    -- Hand the queue head to output, and free what output returns
    if hard_take then
      head_data := output_queue.items[0].codeword;
      assert !isundefined(slot_data[output_queue.items[0].slot]) &
             slot_data[output_queue.items[0].slot] = head_data
             "output slot holds another codeword";
      hand(touched, output_queue.items[0].slot, OWN_OUT);
    endif;
    if out_free != NO_FREE & out_busy then
      hand(touched, out_holder.slot, OWN_FREE);
    endif;

    -- Move the slot tables: queues, decoder pair, output and ingest
    if hard_take then
      out_holder := output_queue.items[0];
      pop(output_queue);
    endif;
    if decoder_done then
      slot_data[dec_slot] := slot_data[rx.slot];
      push(output_queue, dec_slot, rx.codeword);
      undefine slot_data[rx.slot];
    endif;
    if done = DONE_CLEAN then
      push(output_queue, ing_head, ended_codeword);
    endif;
    if out_free != NO_FREE & out_busy then
      finish(out_holder.codeword);
      undefine slot_data[out_holder.slot];
      out_busy := false;
      undefine out_holder;
    endif;
    if hard_take then
      out_busy := true;
    endif;

    if start then
      rx := waiting.items[0];
      dec_slot := free_low;
      pop(waiting);
      dec_busy := true;
    elsif decoder_done then
      dec_busy := false;
      undefine rx;
      undefine dec_slot;
    endif;
    if done = DONE_DECODE then
      assert waiting.count < SLOTS "waiting queue pushed while full";
      push(waiting, ing_head, ended_codeword);
    endif;

    if done != NO_DONE then
      ended_valid := false;
      undefine ended_codeword;
    endif;
    if take then
      if ing_count = 0 | done != NO_DONE then
        ing_head := grant;
      endif;
      ing_tail := grant;
      if done = NO_DONE then
        ing_count := ing_count + 1;
      endif;
    elsif done != NO_DONE then
      ing_head := ing_tail;
      ing_count := ing_count - 1;
    endif;
    if ing_count = 0 then
      undefine ing_head;
      undefine ing_tail;
    endif;
    grant_q := take;

    -- Working set owner and the soft side, on the state at the start of
    -- the cycle
    switch sws0
    case SWS_FREE:
      if rrs_valid then
        sws := SWS_BUILD;
        rrs_valid := false;
        reads_left := SOFT_READS;
        centre := true;
      elsif soft_step then
        rrs_valid := true;
        sets_left := sets_left - 1;
      endif;
    case SWS_BUILD:
      if release then
        sws := SWS_FREE;
        release := false;
        centre := false;
      elsif soft_step & converting then
        sws := SWS_DECODE;
        converting := false;
      elsif soft_step & !read_out then
        read_out := true;
        read_sent := false;
        reads_left := reads_left - 1;
      elsif soft_step then
        -- Take the read's response; a lost centre read leaves nothing to
        -- decode
        read_out := false;
        read_sent := false;
        read_ended := false;
        if !read_good & centre then
          release := true;
          reads_left := 0;
        elsif !read_good | reads_left = 0 then
          converting := true;
          reads_left := 0;
        endif;
        centre := false;
        undefine read_good;
      endif;
    case SWS_DECODE:
      if soft_step then
        sws := SWS_OUTPUT;
      endif;
    case SWS_OUTPUT:
      if soft_take then
        sws_held := true;
      elsif sws_held & out_free != NO_FREE then
        sws_held := false;
        sws := (out_free = FREE_RB) ? SWS_READBACK : SWS_FREE;
      endif;
    case SWS_READBACK:
      if soft_step then
        sws := SWS_FREE;
      endif;
    endswitch;

    -- Count hard takes that pass a waiting working set
    if hard_take & pending_before then
      if overtakes < 2 then
        overtakes := overtakes + 1;
      endif;
    elsif !sws_pending() then
      overtakes := 0;
    endif;

    -- Ingest: the grant ends the request, and a hard codeword asks with its
    -- first beat while no slot is held or asked for
    if grant_q_seen then
      ing_slot := true;
      ing_req := false;
    elsif beat = FIRST_HARD & !ing_slot & !ing_req then
      ing_req := true;
    endif;

    switch beat
    case FIRST_HARD:
      phase := STREAM_SECOND;
      receive_class := HARD;
      receive_codeword := next_codeword;
      next_codeword := next_codeword + 1;
    case FIRST_CUT:
      finish(next_codeword);
      next_codeword := next_codeword + 1;
    case FIRST_SOFT:
      assert sws0 = SWS_BUILD "soft read outside the build";
      phase := STREAM_SECOND;
      receive_class := SOFT;
      read_sent := true;
    case MIDDLE:
      phase := (phase = STREAM_SECOND) ? STREAM_THIRD : STREAM_FOURTH;
    case FOURTH:
      phase := STREAM_BODY;
    case MIDDLE_CUT, FOURTH_CUT, LAST_CUT, LAST_GOOD:
      if receive_class = SOFT then
        read_ended := true;
        read_good := (beat = LAST_GOOD);
      elsif beat = LAST_GOOD then
        ended_valid := true;
        ended_codeword := receive_codeword;
        ing_slot := false;
      else
        finish(receive_codeword);
      endif;
      phase := STREAM_IDLE;
      undefine receive_class;
      undefine receive_codeword;
    else
    endswitch;

    -- Decoder idle while a codeword waits and a slot is free
    if !dec_busy & waiting.count > 0 & free_count() > 0 then
      if starved < 2 then
        starved := starved + 1;
      endif;
    else
      starved := 0;
    endif;
  end;
end;

-- Start the next run once every codeword has finished and the working set
-- is free again
rule "restart"
  (forall c: codeword_t do finished[c] endforall) &
  sws = SWS_FREE & sets_left = 0 & !rrs_valid & phase = STREAM_IDLE
==>
begin
  reset_state();
end;

-- Properties

function holders(s: slot_t): holders_t;
var
  n: holders_t;
begin
  n := 0;
  if owner[s] = OWN_FREE then
    n := n + 1;
  endif;
  if ing_count >= 1 & ing_head = s then
    n := n + 1;
  endif;
  if ing_count = 2 & ing_tail = s then
    n := n + 1;
  endif;
  for k: position_t do
    if k < waiting.count & waiting.items[k].slot = s then
      n := n + 1;
    endif;
    if k < output_queue.count & output_queue.items[k].slot = s then
      n := n + 1;
    endif;
  end;
  if dec_busy & rx.slot = s then
    n := n + 1;
  endif;
  if dec_busy & dec_slot = s then
    n := n + 1;
  endif;
  if out_busy & out_holder.slot = s then
    n := n + 1;
  endif;
  return n;
end;

function owner_matches(s: slot_t): boolean;
begin
  switch owner[s]
  case OWN_FREE:
    return true;
  case OWN_ING:
    return (ing_count >= 1 & ing_head = s) | (ing_count = 2 & ing_tail = s);
  case OWN_WAIT:
    return exists k: position_t do k < waiting.count & waiting.items[k].slot = s endexists;
  case OWN_BFD_RX:
    return dec_busy & rx.slot = s;
  case OWN_BFD_DEC:
    return dec_busy & dec_slot = s;
  case OWN_OUTQ:
    return exists k: position_t do
      k < output_queue.count & output_queue.items[k].slot = s
    endexists;
  case OWN_OUT:
    return out_busy & out_holder.slot = s;
  endswitch;
end;

function copies(c: codeword_t): holders_t;
var
  n: holders_t;
begin
  n := 0;
  if phase != STREAM_IDLE & receive_class != SOFT & receive_codeword = c then
    n := n + 1;
  endif;
  if ended_valid & ended_codeword = c then
    n := n + 1;
  endif;
  for k: position_t do
    if k < waiting.count & waiting.items[k].codeword = c then
      n := n + 1;
    endif;
    if k < output_queue.count & output_queue.items[k].codeword = c then
      n := n + 1;
    endif;
  end;
  if dec_busy & rx.codeword = c then
    n := n + 1;
  endif;
  if out_busy & out_holder.codeword = c then
    n := n + 1;
  endif;
  return n;
end;

invariant "every hard slot has exactly one owner"
  forall s: slot_t do holders(s) = 1 & owner_matches(s) endforall;

invariant "ingest holds the slots its own flag says"
  (ing_slot | ended_valid) -> ing_count >= 1;

-- No slot is granted ahead of a request: ingest owns the slot of its ended
-- codeword and at most one more, which it asked for
invariant "ingest owns only the slots it asked for"
  ing_count = (ended_valid ? 1 : 0) + ((ing_slot | grant_q) ? 1 : 0);

invariant "a grant answers a pending request"
  grant_q -> (ing_req & !ing_slot);

invariant "an accepted codeword is in exactly one place until it finishes"
  forall c: codeword_t do
    copies(c) = ((c < next_codeword & !finished[c]) ? 1 : 0)
  endforall;

invariant "output holds one entry at a time"
  !(out_busy & sws_held);

invariant "hard traffic passes a waiting working set at most once"
  overtakes <= 1;

-- A waiting codeword starts the decoder in the cycle after it is seen.
invariant "the decoder never idles two cycles while a codeword waits and a slot is free"
  starved < 2;

liveness "every codeword finishes"
  forall c: codeword_t do finished[c] endforall;

liveness "the working set returns to free"
  sws = SWS_FREE & sets_left = 0;
