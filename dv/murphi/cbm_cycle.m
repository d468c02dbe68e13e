-- Hard slot allocation cycle by cycle

const
  SLOTS: 4;
  CODEWORDS: 8;

  -- Arbiter switches
  -- make model sets these in copies of the model.
  INGEST_HIGH: true;
  PRIORITY_HOLD: true;
  HOLD_PENDING: false;

type
  slot_t: 0..SLOTS-1;
  pick_t: 0..SLOTS;
  codeword_t: 0..CODEWORDS-1;
  next_t: 0..CODEWORDS;
  position_t: 0..SLOTS-1;
  count_t: 0..SLOTS;
  holders_t: 0..8;
  end_t: enum { GOOD, MALFORMED };
  kind_t: enum { CLEAN, DECODE };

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
  free: array[slot_t] of boolean;
  slot_data: array[slot_t] of codeword_t;
  waiting: queue_t;
  output_queue: queue_t;

  -- tkn_ing
  -- The receive slot is filled or kept from a discarded codeword. The ended
  -- slot holds a codeword whose done has not been sent yet.
  receive_has_slot: boolean;
  receive_slot: slot_t;
  receive_active: boolean;
  receive_codeword: codeword_t;
  ended_valid: boolean;
  ended: holder_t;
  next_codeword: next_t;

  -- tkn_bfd
  decoder_busy: boolean;
  decoder_received: holder_t;
  decoder_decision: slot_t;

  -- tkn_out
  output_busy: boolean;
  output_holder: holder_t;

  -- Codewords completed by tkn_out or discarded by ingest
  finished: array[codeword_t] of boolean;

  -- Cycles the decoder has idled with a codeword waiting and a slot free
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

procedure release_slot(s: slot_t);
begin
  assert !free[s] "slot freed twice";
  free[s] := true;
  undefine slot_data[s];
end;

procedure finish(c: codeword_t);
begin
  assert !finished[c] "codeword finished twice";
  finished[c] := true;
end;

-- Priority encoders over the registered free vector

function lowest_free(): pick_t;
begin
  for s: slot_t do
    if free[s] then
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
    if free[s] then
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
    if free[s] then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- Keep the last free slot while the idle decoder may need it
function priority_hold(): boolean;
begin
  return PRIORITY_HOLD & !decoder_busy &
         (waiting.count > 0 | (HOLD_PENDING & (ended_valid | receive_has_slot))) &
         free_count() <= 1;
end;

procedure reset_state();
begin
  for s: slot_t do
    free[s] := true;
    undefine slot_data[s];
  end;
  waiting.count := 0;
  undefine waiting.items;
  output_queue.count := 0;
  undefine output_queue.items;

  receive_has_slot := false;
  undefine receive_slot;
  receive_active := false;
  undefine receive_codeword;
  ended_valid := false;
  undefine ended;
  next_codeword := 0;

  decoder_busy := false;
  undefine decoder_received;
  undefine decoder_decision;

  output_busy := false;
  undefine output_holder;

  for c: codeword_t do
    finished[c] := false;
  end;
  starved := 0;
end;

startstate "reset"
begin
  reset_state();
end;

-- One clock cycle
-- The inputs are a first beat offered on the stream, the last beat of the
-- codeword being received, the done of an ended codeword with its kind, the
-- decoder finishing, output finishing its slot and output ready for the next.
-- Every decision is taken on the registers at the start of the cycle, so a
-- slot freed or queued in a cycle is seen from the next one.
ruleset offer: boolean; last: boolean; last_end: end_t; done: boolean;
        kind: kind_t; decoder_done: boolean; output_done: boolean;
        output_ready: boolean do
  rule "clock"
    (!offer | (!receive_active & next_codeword < CODEWORDS)) &
    (!last | (receive_active & !ended_valid)) &
    (last | last_end = GOOD) &
    (!done | ended_valid) &
    (done | kind = CLEAN) &
    (!decoder_done | decoder_busy) &
    (!output_done | output_busy) &
    (!output_ready | (output_queue.count > 0 & (!output_busy | output_done))) &
    (offer | last | done | decoder_done | output_done | output_ready |
     (!decoder_busy & waiting.count > 0 & free_count() > 0))
  ==>
  var
    decision: pick_t;
    grant: pick_t;
    start: boolean;
    accept: boolean;
    take: boolean;
  begin
    -- Arbitrate on the registered state
    decision := lowest_free();
    start := !decoder_busy & waiting.count > 0 & decision < SLOTS;
    take := offer & !receive_has_slot;
    if INGEST_HIGH then
      grant := highest_free();
    else
      grant := lowest_free();
    endif;
    accept := offer & (receive_has_slot | (grant < SLOTS & !priority_hold()));

    -- Hand the output queue head to tkn_out, possibly as it frees its slot
    if output_done then
      release_slot(output_holder.slot);
      finish(output_holder.codeword);
      output_busy := false;
      undefine output_holder;
    endif;
    if output_ready then
      output_holder := output_queue.items[0];
      pop(output_queue);
      assert !isundefined(slot_data[output_holder.slot]) &
             slot_data[output_holder.slot] = output_holder.codeword
             "output slot holds another codeword";
      output_busy := true;
    endif;

    -- Queue the decision word ahead of an ingest codeword of the same cycle
    if decoder_done then
      assert !isundefined(slot_data[decoder_received.slot])
             "decoder received slot lost its data";
      slot_data[decoder_decision] := slot_data[decoder_received.slot];
      push(output_queue, decoder_decision, decoder_received.codeword);
      release_slot(decoder_received.slot);
      decoder_busy := false;
      undefine decoder_received;
      undefine decoder_decision;
    endif;

    -- Route the ended codeword at its done
    if done then
      if kind = CLEAN then
        push(output_queue, ended.slot, ended.codeword);
      else
        push(waiting, ended.slot, ended.codeword);
      endif;
      ended_valid := false;
      undefine ended;
    endif;

    -- Start the decoder on the oldest waiting codeword
    if start then
      decoder_received := waiting.items[0];
      pop(waiting);
      assert !isundefined(slot_data[decoder_received.slot]) &
             slot_data[decoder_received.slot] = decoder_received.codeword
             "received slot holds another codeword";
      free[decision] := false;
      decoder_decision := decision;
      decoder_busy := true;
    endif;

    -- End the codeword being received
    -- A discarded codeword leaves its slot with ingest for the next one.
    if last then
      if last_end = GOOD then
        slot_data[receive_slot] := receive_codeword;
        ended_valid := true;
        ended.slot := receive_slot;
        ended.codeword := receive_codeword;
        receive_has_slot := false;
        undefine receive_slot;
      else
        undefine slot_data[receive_slot];
        finish(receive_codeword);
      endif;
      receive_active := false;
      undefine receive_codeword;
    endif;

    -- Accept a first beat into a held or newly granted slot
    if accept then
      if take then
        free[grant] := false;
        receive_has_slot := true;
        receive_slot := grant;
      endif;
      receive_active := true;
      receive_codeword := next_codeword;
      next_codeword := next_codeword + 1;
    endif;

    if !decoder_busy & waiting.count > 0 & free_count() > 0 then
      if starved < 2 then
        starved := starved + 1;
      endif;
    else
      starved := 0;
    endif;
  end;
end;

-- Start the next run once every codeword has finished
rule "restart"
  forall c: codeword_t do finished[c] endforall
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
  if free[s] then
    n := n + 1;
  endif;
  if receive_has_slot & receive_slot = s then
    n := n + 1;
  endif;
  if ended_valid & ended.slot = s then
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
  if decoder_busy & decoder_received.slot = s then
    n := n + 1;
  endif;
  if decoder_busy & decoder_decision = s then
    n := n + 1;
  endif;
  if output_busy & output_holder.slot = s then
    n := n + 1;
  endif;
  return n;
end;

function copies(c: codeword_t): holders_t;
var
  n: holders_t;
begin
  n := 0;
  if receive_active & receive_codeword = c then
    n := n + 1;
  endif;
  if ended_valid & ended.codeword = c then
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
  if decoder_busy & decoder_received.codeword = c then
    n := n + 1;
  endif;
  if output_busy & output_holder.codeword = c then
    n := n + 1;
  endif;
  return n;
end;

invariant "every hard slot has exactly one owner"
  forall s: slot_t do holders(s) = 1 endforall;

invariant "an accepted codeword is in exactly one place until it finishes"
  forall c: codeword_t do
    copies(c) = ((c < next_codeword & !finished[c]) ? 1 : 0)
  endforall;

-- A waiting codeword starts the decoder in the cycle after it is seen.
invariant "the decoder never idles two cycles while a codeword waits and a slot is free"
  starved < 2;

liveness "every codeword finishes"
  forall c: codeword_t do finished[c] endforall;
