-- Slot and working set ownership and completion order

const
  SLOTS: 4;
  PAGES: 2;
  PAGE_CODEWORDS: 2;
  CODEWORDS: 4;
  REREADS: 1;
  READ_DEPTH: 2;

  -- Fault budget of a run
  -- Stream faults are malformed, skipped or repeated codewords and FAIL
  -- responses. Result failures are decode failures and CRC mismatches.
  STREAM_FAULTS: 0;
  RESULT_FAILURES: true;

  -- Stream faults only on soft reads, so that a run with failing results
  -- can lose a centre read within the state budget
  SOFT_FAULTS_ONLY: false;

  -- A codeword still failing after its re-read goes to a soft decode
  SOFT_STEP: true;

  -- Rule switches
  -- make model sets these and the fault budget in copies of the model.
  PRIORITY_RULE: true;
  FAILURE_STORE: true;
  SOFT_FIRST: true;

type
  slot_t: scalarset(SLOTS);
  page_t: 0..PAGES-1;
  index_t: 0..PAGE_CODEWORDS-1;
  next_t: 0..PAGE_CODEWORDS;
  codeword_t: 0..CODEWORDS-1;
  position_t: 0..SLOTS-1;
  count_t: 0..SLOTS;
  depth_t: 0..READ_DEPTH-1;
  reads_t: 0..READ_DEPTH;
  reread_t: 0..REREADS;
  holders_t: 0..8;
  outcome_t: enum { CLEAN, DECODE, MALFORMED };
  result_t: enum { PASS, FAIL };
  entry_t: enum { ENTRY_IDLE, RESERVED, WRITING, WRITTEN };
  phase_t: enum { COLLECT, READ, SOFT };
  stage_t: enum { TAG, BODY };
  sws_t: enum { SWS_FREE, SWS_BUILD, SWS_DECODE, SWS_OUTPUT, SWS_READBACK };
  soft_phase_t: enum { S_GRANT, S_READ, S_CONV, S_RESULT };

  holder_t: record
    slot: slot_t;
    codeword: codeword_t;
  end;

  queue_t: record
    items: array[position_t] of holder_t;
    count: count_t;
  end;

  read_t: record
    soft: boolean;
    requested: array[index_t] of boolean;
    sent: array[index_t] of boolean;
    intact: array[index_t] of boolean;
  end;

var
  -- tkn_cbm
  free: array[slot_t] of boolean;
  slot_data: array[slot_t] of codeword_t;
  waiting: queue_t;
  output_queue: queue_t;
  sws: sws_t;
  sws_codeword: codeword_t;

  -- tkn_ing
  -- A codeword that needs a slot waits at its fourth beat (TAG); a soft one,
  -- or one that reuses the kept slot, never does.
  ingest_has_slot: boolean;
  ingest_slot: slot_t;
  ingest_active: boolean;
  ingest_codeword: codeword_t;
  ingest_keep: boolean;
  ingest_soft: boolean;
  ingest_stage: stage_t;

  -- tkn_bfd
  decoder_busy: boolean;
  decoder_received: holder_t;
  decoder_decision: slot_t;

  -- tkn_out
  output_busy: boolean;
  output_holder: holder_t;
  output_result: result_t;
  output_soft: boolean;
  overtakes: 0..2;

  -- channel controller, one die per page
  reads: array[page_t] of array[depth_t] of read_t;
  read_count: array[page_t] of reads_t;
  faults_left: 0..STREAM_FAULTS;

  -- tkn_rrs
  repeated: array[codeword_t] of boolean;
  pending: array[codeword_t] of boolean;
  rereads: array[codeword_t] of reread_t;
  context_busy: boolean;
  context_page: page_t;
  context_phase: phase_t;

  -- tkn_rrs_soft, one sequence at a time in request order
  soft_wait: array[codeword_t] of boolean;
  soft_busy: boolean;
  soft_codeword: codeword_t;
  soft_phase: soft_phase_t;
  soft_built: boolean;

  -- tkn_reg
  admitted: 0..PAGES;
  entry: array[codeword_t] of entry_t;
  tail: 0..CODEWORDS;

-- Codeword numbering

function codeword_of(p: page_t; i: index_t): codeword_t;
begin
  return p * PAGE_CODEWORDS + i;
end;

function page_of(c: codeword_t): page_t;
begin
  return c / PAGE_CODEWORDS;
end;

function index_of(c: codeword_t): index_t;
begin
  return c % PAGE_CODEWORDS;
end;

function complete(c: codeword_t): boolean;
begin
  return entry[c] = WRITING | entry[c] = WRITTEN;
end;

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

-- One decision slot is held back while the idle decoder has a codeword waiting.
function ingest_may_take(): boolean;
var
  n: count_t;
begin
  if !PRIORITY_RULE | decoder_busy | waiting.count = 0 then
    return true;
  endif;
  n := 0;
  for s: slot_t do
    if free[s] then
      n := n + 1;
    endif;
  end;
  return n >= 2;
end;

-- Ingest keeps its slot through discarded codewords. A hard codeword looks
-- its tag up at the first beat and takes a slot at the fourth.
procedure ingest_start(c: codeword_t; keep: boolean; soft: boolean);
begin
  ingest_active := true;
  ingest_codeword := c;
  ingest_keep := keep;
  ingest_soft := soft;
  if soft | ingest_has_slot then
    ingest_stage := BODY;
  else
    ingest_stage := TAG;
  endif;
end;

-- Read queues of the channel controller

procedure issue_read(p: page_t; r: read_t);
begin
  assert read_count[p] < READ_DEPTH "read queue overflow";
  reads[p][read_count[p]] := r;
  read_count[p] := read_count[p] + 1;
end;

procedure retire_read(p: page_t);
begin
  for k: depth_t do
    if k + 1 < read_count[p] then
      reads[p][k] := reads[p][k + 1];
    endif;
  end;
  read_count[p] := read_count[p] - 1;
  undefine reads[p][read_count[p]];
end;

function next_unsent(p: page_t): next_t;
begin
  for i: index_t do
    if reads[p][0].requested[i] & !reads[p][0].sent[i] then
      return i;
    endif;
  end;
  return PAGE_CODEWORDS;
end;

function nothing_sent(p: page_t): boolean;
begin
  return forall i: index_t do !reads[p][0].sent[i] endforall;
end;

-- Reports between units
-- A report that the receiving state does not expect stops the run.

procedure report_failure(c: codeword_t);
begin
  if pending[c] | complete(c) then
    error "failure reported for a codeword already pending or complete";
  endif;
  pending[c] := true;
end;

procedure report_completion(c: codeword_t);
begin
  if entry[c] != RESERVED then
    error "completion requested for an entry that is not reserved";
  endif;
  entry[c] := WRITING;
end;

procedure end_soft();
begin
  soft_busy := false;
  undefine soft_codeword;
  undefine soft_phase;
  soft_built := false;
end;

-- The soft sequence ends without a decode when its centre read is lost
procedure answer_soft_read(p: page_t);
begin
  assert soft_busy & soft_phase = S_READ & page_of(soft_codeword) = p
         "soft read response without a soft sequence waiting";
  retire_read(p);
  if soft_built then
    soft_phase := S_CONV;
  else
    assert sws = SWS_BUILD "release of a working set not being built";
    sws := SWS_FREE;
    undefine sws_codeword;
    report_completion(soft_codeword);
    end_soft();
  endif;
end;

-- Ask once more for codewords of the head read that were not delivered intact
procedure answer_read(p: page_t; all: boolean);
var
  r: read_t;
  any: boolean;
begin
  if reads[p][0].soft then
    answer_soft_read(p);
    return;
  endif;
  any := false;
  r.soft := false;
  for i: index_t do
    r.requested[i] := false;
    r.sent[i] := false;
    r.intact[i] := false;
    if reads[p][0].requested[i] & (all | !reads[p][0].intact[i]) then
      if repeated[codeword_of(p, i)] then
        report_failure(codeword_of(p, i));
      else
        repeated[codeword_of(p, i)] := true;
        r.requested[i] := true;
        any := true;
      endif;
    endif;
  end;
  retire_read(p);
  if any then
    issue_read(p, r);
  endif;
end;

-- Recovery page selection

function has_pending(p: page_t): boolean;
begin
  return exists i: index_t do pending[codeword_of(p, i)] endexists;
end;

function in_soft(c: codeword_t): boolean;
begin
  return soft_wait[c] | (soft_busy & soft_codeword = c);
end;

function has_soft(p: page_t): boolean;
begin
  return exists i: index_t do in_soft(codeword_of(p, i)) endexists;
end;

function settled(p: page_t): boolean;
begin
  return forall i: index_t do
    complete(codeword_of(p, i)) | pending[codeword_of(p, i)] | in_soft(codeword_of(p, i))
  endforall;
end;

procedure close_context();
begin
  context_busy := false;
  undefine context_page;
  undefine context_phase;
end;

function next_recovery_page(p: page_t): boolean;
begin
  return has_pending(p) & settled(p) &
         forall q: page_t do q < p -> !has_pending(q) endforall;
end;

function failure_accepted(p: page_t): boolean;
begin
  return FAILURE_STORE | !context_busy | context_page = p;
end;

-- Reset state

startstate "reset"
begin
  for s: slot_t do
    free[s] := true;
    undefine slot_data[s];
  end;
  waiting.count := 0;
  undefine waiting.items;
  output_queue.count := 0;
  undefine output_queue.items;
  sws := SWS_FREE;
  undefine sws_codeword;

  ingest_has_slot := false;
  undefine ingest_slot;
  ingest_active := false;
  undefine ingest_codeword;
  undefine ingest_keep;
  undefine ingest_soft;
  undefine ingest_stage;

  decoder_busy := false;
  undefine decoder_received;
  undefine decoder_decision;

  output_busy := false;
  undefine output_holder;
  undefine output_result;
  undefine output_soft;
  overtakes := 0;

  for p: page_t do
    read_count[p] := 0;
    undefine reads[p];
  end;
  faults_left := STREAM_FAULTS;

  for c: codeword_t do
    repeated[c] := false;
    pending[c] := false;
    rereads[c] := 0;
    entry[c] := ENTRY_IDLE;
    soft_wait[c] := false;
  end;
  context_busy := false;
  undefine context_page;
  undefine context_phase;
  soft_busy := false;
  undefine soft_codeword;
  undefine soft_phase;
  soft_built := false;

  admitted := 0;
  tail := 0;
end;

-- Admission

rule "admit the next job and issue its first read"
  admitted < PAGES
==>
var
  r: read_t;
begin
  r.soft := false;
  for i: index_t do
    entry[codeword_of(admitted, i)] := RESERVED;
    r.requested[i] := true;
    r.sent[i] := false;
    r.intact[i] := false;
  end;
  issue_read(admitted, r);
  admitted := admitted + 1;
end;

-- Channel stream and ingest

ruleset p: page_t do
  rule "channel sends the first beat of the next codeword of a read"
    read_count[p] > 0 & next_unsent(p) < PAGE_CODEWORDS & !ingest_active
  ==>
  begin
    ingest_start(codeword_of(p, next_unsent(p)), true, reads[p][0].soft);
    reads[p][0].sent[next_unsent(p)] := true;
  end;
end;

ruleset s: slot_t do
  rule "ingest takes a slot at the fourth beat"
    ingest_active & ingest_stage = TAG & free[s] & ingest_may_take()
  ==>
  begin
    free[s] := false;
    ingest_has_slot := true;
    ingest_slot := s;
    ingest_stage := BODY;
  end;
end;

-- An index not yet delivered intact is taken as a new delivery.
ruleset p: page_t; i: index_t do
  rule "channel repeats a codeword index of a read"
    faults_left > 0 & read_count[p] > 0 & !reads[p][0].soft & reads[p][0].sent[i] &
    !ingest_active
  ==>
  begin
    ingest_start(codeword_of(p, i), !reads[p][0].intact[i], false);
    faults_left := faults_left - 1;
  end;
end;

ruleset p: page_t do
  rule "channel skips a codeword of a read"
    faults_left > 0 & read_count[p] > 0 & next_unsent(p) < PAGE_CODEWORDS &
    (!SOFT_FAULTS_ONLY | reads[p][0].soft)
  ==>
  begin
    reads[p][0].sent[next_unsent(p)] := true;
    faults_left := faults_left - 1;
  end;

  rule "channel answers a read with FAIL and no data"
    faults_left > 0 & read_count[p] > 0 & nothing_sent(p) &
    (!SOFT_FAULTS_ONLY | reads[p][0].soft)
  ==>
  begin
    answer_read(p, true);
    faults_left := faults_left - 1;
  end;

  rule "channel answers a read with OK after its last beat"
    read_count[p] > 0 & next_unsent(p) = PAGE_CODEWORDS &
    !(ingest_active & page_of(ingest_codeword) = p)
  ==>
  begin
    answer_read(p, false);
  end;
end;

-- A codeword cut before its fourth beat ends without a slot.
ruleset outcome: outcome_t do
  rule "ingest ends the codeword at its last beat"
    ingest_active & (ingest_stage = BODY | outcome = MALFORMED) &
    (ingest_keep | outcome = MALFORMED) &
    (outcome != MALFORMED | !ingest_keep |
     (faults_left > 0 & (!SOFT_FAULTS_ONLY | ingest_soft))) &
    (!ingest_soft | outcome != CLEAN)
  ==>
  begin
    if outcome = MALFORMED & ingest_keep then
      faults_left := faults_left - 1;
    endif;
    if ingest_soft then
      -- Forward the soft codeword to the builder
      if outcome != MALFORMED then
        reads[page_of(ingest_codeword)][0].intact[index_of(ingest_codeword)] := true;
        assert sws = SWS_BUILD & sws_codeword = ingest_codeword &
               soft_busy & soft_phase = S_READ
               "soft read reaches a builder that does not hold its codeword";
        soft_built := true;
      endif;
    elsif !ingest_keep | outcome = MALFORMED then
      if ingest_has_slot then
        undefine slot_data[ingest_slot];
      endif;
    else
      reads[page_of(ingest_codeword)][0].intact[index_of(ingest_codeword)] := true;
      slot_data[ingest_slot] := ingest_codeword;
      if outcome = CLEAN then
        push(output_queue, ingest_slot, ingest_codeword);
      else
        push(waiting, ingest_slot, ingest_codeword);
      endif;
      ingest_has_slot := false;
      undefine ingest_slot;
    endif;
    ingest_active := false;
    undefine ingest_codeword;
    undefine ingest_keep;
    undefine ingest_soft;
    undefine ingest_stage;
  end;
end;

-- Bit-flipping decoder

ruleset s: slot_t do
  rule "decoder takes the oldest waiting codeword and a decision slot"
    !decoder_busy & waiting.count > 0 & free[s]
  ==>
  begin
    decoder_received := waiting.items[0];
    pop(waiting);
    assert !isundefined(slot_data[decoder_received.slot]) &
           slot_data[decoder_received.slot] = decoder_received.codeword
           "received slot holds another codeword";
    free[s] := false;
    decoder_decision := s;
    decoder_busy := true;
  end;
end;

rule "decoder passes the decision slot to output"
  decoder_busy
==>
begin
  slot_data[decoder_decision] := slot_data[decoder_received.slot];
  push(output_queue, decoder_decision, decoder_received.codeword);
  release_slot(decoder_received.slot);
  decoder_busy := false;
  undefine decoder_received;
  undefine decoder_decision;
end;

-- Output

-- A failing result stands for a decode failure or a CRC mismatch.
-- The result is fixed by the slot contents, so it is drawn when the slot is taken.
function sws_pending(): boolean;
begin
  return sws = SWS_OUTPUT & !(output_busy & output_soft);
end;

-- The working set goes ahead of the hard queue; with SOFT_FIRST false it
-- waits until the hard queue is empty.
ruleset result: result_t do
  rule "output takes the oldest queued slot"
    !output_busy & output_queue.count > 0 & (result = PASS | RESULT_FAILURES) &
    (!SOFT_FIRST | !sws_pending())
  ==>
  begin
    if sws_pending() & overtakes < 2 then
      overtakes := overtakes + 1;
    endif;
    output_soft := false;
    output_holder := output_queue.items[0];
    pop(output_queue);
    assert !isundefined(slot_data[output_holder.slot]) &
           slot_data[output_holder.slot] = output_holder.codeword
           "output slot holds another codeword";
    output_result := result;
    output_busy := true;
  end;

  rule "output takes the working set"
    !output_busy & sws_pending() & (SOFT_FIRST | output_queue.count = 0)
  ==>
  begin
    assert soft_busy & soft_phase = S_RESULT & sws_codeword = soft_codeword
           "working set holds another codeword";
    output_soft := true;
    output_result := result;
    output_busy := true;
    overtakes := 0;
  end;
end;

-- A passing soft decode frees the set for its read-back, and the sequence
-- requests the completion after it. A failing one frees the set at once.
rule "output frees the working set and hands the result to the sequencer"
  output_busy & output_soft
==>
begin
  if output_result = PASS then
    sws := SWS_READBACK;
  else
    sws := SWS_FREE;
    undefine sws_codeword;
    report_completion(soft_codeword);
    end_soft();
  endif;
  output_busy := false;
  undefine output_soft;
  undefine output_result;
end;

-- The recovery sequencer turns a passing result into a completion request.
rule "output frees its slot and hands the result to the recovery sequencer"
  output_busy & !output_soft &
  (output_result = PASS | failure_accepted(page_of(output_holder.codeword)))
==>
begin
  release_slot(output_holder.slot);
  if output_result = PASS then
    report_completion(output_holder.codeword);
  else
    if !context_busy & !FAILURE_STORE then
      context_busy := true;
      context_page := page_of(output_holder.codeword);
      context_phase := COLLECT;
    endif;
    report_failure(output_holder.codeword);
  endif;
  output_busy := false;
  undefine output_holder;
  undefine output_result;
  undefine output_soft;
end;

-- Recovery sequencer

ruleset p: page_t do
  -- Re-read failing codewords within the cap and complete the others
  rule "recovery re-reads the failing codewords of a page"
    (!context_busy & next_recovery_page(p)) |
    (context_busy & context_page = p & context_phase = COLLECT &
     has_pending(p) & settled(p))
  ==>
  var
    r: read_t;
    any: boolean;
  begin
    any := false;
    r.soft := false;
    for i: index_t do
      r.requested[i] := false;
      r.sent[i] := false;
      r.intact[i] := false;
      if pending[codeword_of(p, i)] then
        pending[codeword_of(p, i)] := false;
        if rereads[codeword_of(p, i)] < REREADS then
          rereads[codeword_of(p, i)] := rereads[codeword_of(p, i)] + 1;
          r.requested[i] := true;
          any := true;
        elsif SOFT_STEP then
          soft_wait[codeword_of(p, i)] := true;
        else
          report_completion(codeword_of(p, i));
        endif;
      endif;
    end;
    if any then
      issue_read(p, r);
      context_busy := true;
      context_page := p;
      context_phase := READ;
    elsif has_soft(p) then
      context_busy := true;
      context_page := p;
      context_phase := SOFT;
    else
      close_context();
    endif;
  end;

  rule "recovery closes a page once its re-read has settled"
    context_busy & context_page = p & context_phase = READ & settled(p)
  ==>
  begin
    if has_pending(p) then
      context_phase := COLLECT;
    elsif has_soft(p) then
      context_phase := SOFT;
    else
      close_context();
    endif;
  end;

  rule "recovery closes a page once its soft decodes have ended"
    context_busy & context_page = p & context_phase = SOFT & !has_soft(p)
  ==>
  begin
    close_context();
  end;
end;

-- Soft sequence

ruleset c: codeword_t do
  rule "soft sequence starts on the oldest queued codeword"
    !soft_busy & soft_wait[c] &
    forall d: codeword_t do d < c -> !soft_wait[d] endforall
  ==>
  begin
    soft_wait[c] := false;
    soft_busy := true;
    soft_codeword := c;
    soft_phase := S_GRANT;
    soft_built := false;
  end;
end;

-- The centre read asks for the one codeword
rule "soft sequence is granted the working set and sends its centre read"
  soft_busy & soft_phase = S_GRANT & sws = SWS_FREE
==>
var
  r: read_t;
begin
  sws := SWS_BUILD;
  sws_codeword := soft_codeword;
  r.soft := true;
  for i: index_t do
    r.requested[i] := (i = index_of(soft_codeword));
    r.sent[i] := false;
    r.intact[i] := false;
  end;
  issue_read(page_of(soft_codeword), r);
  soft_phase := S_READ;
end;

rule "builder converts the bins and the soft decoder starts"
  soft_busy & soft_phase = S_CONV & sws = SWS_BUILD
==>
begin
  sws := SWS_DECODE;
  soft_phase := S_RESULT;
end;

rule "soft decoder finishes and the set joins output"
  sws = SWS_DECODE
==>
begin
  sws := SWS_OUTPUT;
end;

rule "read-back ends and the sequence requests the completion"
  sws = SWS_READBACK
==>
begin
  sws := SWS_FREE;
  undefine sws_codeword;
  report_completion(soft_codeword);
  end_soft();
end;

-- Completion ring

-- Advance the tail over the written prefix
ruleset c: codeword_t do
  rule "completion record write gets its response"
    entry[c] = WRITING
  ==>
  begin
    entry[c] := WRITTEN;
    while tail < CODEWORDS & entry[tail] = WRITTEN do
      tail := tail + 1;
    end;
  end;
end;

-- Keep the finished state from counting as a deadlock
rule "every completion is published"
  tail = CODEWORDS
==>
begin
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
  if ingest_has_slot & ingest_slot = s then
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
  if output_busy & !output_soft & output_holder.slot = s then
    n := n + 1;
  endif;
  return n;
end;

function in_ingest(c: codeword_t): boolean;
begin
  return ingest_active & ingest_keep & !ingest_soft & ingest_codeword = c;
end;

function copies(c: codeword_t): holders_t;
var
  n: holders_t;
begin
  n := 0;
  for k: depth_t do
    if k < read_count[page_of(c)] & !reads[page_of(c)][k].soft &
       reads[page_of(c)][k].requested[index_of(c)] &
       !reads[page_of(c)][k].intact[index_of(c)] &
       !(k = 0 & in_ingest(c)) then
      n := n + 1;
    endif;
  end;
  if in_ingest(c) then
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
  if output_busy & !output_soft & output_holder.codeword = c then
    n := n + 1;
  endif;
  if pending[c] then
    n := n + 1;
  endif;
  if in_soft(c) then
    n := n + 1;
  endif;
  return n;
end;

invariant "every hard slot has exactly one owner"
  forall s: slot_t do holders(s) = 1 endforall;

invariant "an accepted codeword is in exactly one place until it completes"
  forall c: codeword_t do
    copies(c) = (entry[c] = RESERVED ? 1 : 0)
  endforall;

invariant "the completion tail never passes an unwritten record"
  forall c: codeword_t do c < tail -> entry[c] = WRITTEN endforall;

-- The owner code of the working set names its one user
invariant "the working set has exactly one user"
  (sws = SWS_FREE ->
     !(soft_busy & (soft_phase = S_READ | soft_phase = S_CONV)) & !(output_busy & output_soft)) &
  (sws = SWS_BUILD ->
     soft_busy & (soft_phase = S_READ | soft_phase = S_CONV) & sws_codeword = soft_codeword) &
  ((sws = SWS_DECODE | sws = SWS_READBACK) ->
     soft_busy & soft_phase = S_RESULT & sws_codeword = soft_codeword &
     !(output_busy & output_soft)) &
  (sws = SWS_OUTPUT -> soft_busy & soft_phase = S_RESULT & sws_codeword = soft_codeword);

invariant "hard traffic passes a waiting working set at most once"
  overtakes <= 1;

invariant "the decoder holds two different slots"
  decoder_busy -> decoder_received.slot != decoder_decision;

liveness "every accepted codeword is published"
  tail = CODEWORDS;
