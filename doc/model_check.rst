Model checking and formal proofs
================================

Two Murphi models check how the four hard slots and the soft working set of
``tkn_cbm`` pass between ingest, the bit-flipping decoder, the soft path,
output and recovery, and how completions reach the ring. The message model
(``dv/murphi/slots_ownership.m``) follows every codeword from admission to
its published completion, with the units exchanging slots, the working set
and reports in any interleaving. The cycle model (``dv/murphi/cbm_cycle.m``)
follows the tables of ``tkn_cbm`` cycle by cycle, with the stalls and
bypasses of its RTL, where several requests meet in one cycle. Both are
written at the smallest size at which requests collide.

SymbiYosys proofs then check the RTL itself: the common FIFO, the reset
synchronizer, the slot and working-set tables of ``tkn_cbm``, the request
port, the completion arbiter and the event turns of the recovery engine in
``tkn_rrs``, the sweep and update ordering of ``tkn_rlt``, and the in-order
publication of completions by ``tkn_reg_cq``.

Running the models
------------------

``make model`` runs every model and every variant with rumur (Debian package
``rumur``) and compiles each generated verifier with ``gcc -O2 -mcx16``. It
is not part of CI. Each run prints its verdict, its state count, the rules
fired and its time, and the run ends with a pass and fail count. A run fails
when rumur reports an error that was not expected, when a variant does not
stop on its expected error, or when a verifier runs past 300 seconds. The
verifier output, including every counterexample trace, is kept in
``build/murphi/<run>.log``. Passing runs use two threads
(``MURPHI_THREADS``). Failing variants run on one thread, so that the trace
is a shortest one.

.. list-table::
   :header-rows: 1

   * - Run
     - Model and constants
     - Expected result
     - States
     - Rules fired
     - Time
   * - ``slots_ownership``
     - Message model as written
     - No error
     - 144,496
     - 580,453
     - 36 s
   * - ``slots_stream_faults``
     - ``STREAM_FAULTS=2``, ``RESULT_FAILURES=false``
     - No error
     - 397,305
     - 1,707,648
     - 107 s
   * - ``slots_soft_faults``
     - ``STREAM_FAULTS=1``, ``SOFT_FAULTS_ONLY=true``
     - No error
     - 754,283
     - 3,655,772
     - 148 s
   * - ``slots_no_priority``
     - ``PRIORITY_RULE=false``
     - Deadlock
     - 5,293
     - 15,487
     - below 1 s
   * - ``slots_blocking_report``
     - ``FAILURE_STORE=false``
     - Deadlock
     - 10,113
     - 32,474
     - 1 s
   * - ``slots_hard_first``
     - ``SOFT_FIRST=false``
     - Hard traffic passes the working set twice
     - 108,066
     - 429,800
     - 9 s
   * - ``cbm_cycle``
     - Cycle model as written
     - No error
     - 154,304
     - 2,310,747
     - 143 s
   * - ``cbm_cycle_shared_encoder``
     - ``INGEST_HIGH=false``
     - Two owner changes of one slot in one cycle
     - 374
     - 1,796
     - below 1 s
   * - ``cbm_cycle_no_hold``
     - ``PRIORITY_HOLD=false``
     - Two owner changes of one slot in one cycle
     - 35,752
     - 425,217
     - 15 s
   * - ``cbm_cycle_no_offer_hold``
     - ``OFFER_HOLD=false``
     - Output offer changed before it was taken
     - 18,002
     - 167,059
     - 7 s
   * - ``cbm_cycle_hard_first``
     - ``SOFT_FIRST=false``
     - Hard traffic passes the working set twice
     - 44,141
     - 504,416
     - 20 s

The times were taken with rumur 2025.02.02 on a machine shared with other
jobs (load average 11 to 18 on 8 cores), so they are upper bounds. The
message-model runs come from one ``make model``, and the cycle-model runs
from a second run of the cycle model's five runs alone, after the cycle
model had been cut to one soft read. The verifiers of the two took 301 s
and 185 s.
Every run passed: the models as written find no error, and every variant
stops on its expected error. The longest run, ``slots_soft_faults``, stays
within the five-minute limit, and ``cbm_cycle`` ran past it in the first
run, with one offset soft read as well, on the loaded machine.

Message model
-------------

Every unit keeps its own view of what it holds. ``tkn_cbm`` has the free
vector, the waiting queue, the output queue and the owner of the working set
with the codeword it holds. Ingest has its slot, the decoder its received
and decision slots, and output the slot or the working set it drains. A
grant clears a free bit and records the slot in the receiving unit, so a
double grant shows up as a slot with two holders. Each slot also holds the
number of the codeword written into it. The decoder copies it from the
received slot to the decision slot when it finishes, and output compares it
with the codeword named by the queue entry. Free slots have their contents
undefined, which keeps the state space small and turns any read of a stale
slot into an error.

Ingest looks a codeword's tag up at its first beat and takes a hard slot at
its fourth, so the stream waits there, and only there, for a slot. A soft
codeword never takes a slot. It goes to the builder, and the model checks
that the builder holds the working set for exactly that codeword.

The channel controller keeps one read queue per die, with the requested,
sent and intact codewords of each read. ``tkn_rrs`` keeps, per codeword, the
first-step repeat, a failing flag and the recovery re-read count, plus one
recovery context and the soft sequence of ``tkn_rrs_soft``. ``tkn_reg``
keeps each ring entry as idle, reserved, written or answered, and the tail.
A report that its receiver does not expect is an error. This covers a
failure for a codeword that is already failing or complete, a completion
request for an entry that is not reserved, and a soft read response without
a waiting soft sequence.

The size is 4 slots, 2 jobs of 2 codewords on 2 dies and 1 recovery context.
Each codeword has one first-step repeat and one recovery re-read. At the last
beat ingest routes a codeword as clean (output queue, which also stands for
erased), as needing decode (waiting queue) or as malformed. Output draws a
passing or failing result, where failing stands for a decode failure or a
CRC mismatch, and hands it to ``tkn_rrs``. A codeword still failing after
its re-read is queued for a soft decode. The soft sequence takes the oldest
queued codeword, is granted the working set when it is ``FREE``, sends the
centre read and, once the read is answered, converts, decodes and puts the
set on the output queue. Output takes the set ahead of every hard slot. A
passing soft result goes to ``READBACK`` and the completion is requested
after the read-back; a failing one frees the set and completes at once. A
lost centre read releases the set in ``BUILD`` and completes the codeword.
Stream faults are malformed, skipped and repeated codewords and FAIL
responses. The default run has no stream faults and lets any result fail.
``slots_stream_faults`` has two stream faults and only passing results, so
that a codeword can fail its first step twice and reach recovery that way.
``slots_soft_faults`` lets any result fail and has one stream fault, which
only a soft read can take, so that a centre read can be lost and the set
released.

The model checks the following properties.

- Every hard slot has exactly one owner.
- The working set has exactly one user, and the owner code of ``tkn_cbm``
  names it.
- An accepted codeword is in exactly one place (channel, ingest, a queue,
  the decoder, output, the failing set of ``tkn_rrs`` or the soft queue or
  sequence) until its completion is requested, and nowhere after that.
- The slot or working set that the decoder or output reads holds the
  codeword it expects.
- Hard traffic passes a waiting working set at most once.
- ``CQ_TAIL`` never passes an entry whose record write has no response.
- No state is stuck before every completion is published, and from every
  state every completion can still be published.

Cycle model
-----------

The cycle model has one rule per clock cycle. Its inputs are the beat of the
cycle (a first beat of a hard or soft codeword, a codeword cut at its
first beat, a second or third beat, a fourth beat, each cut or not, and a
good or cut last beat), the done of an ended codeword with its kind, the
decoder finishing, output ready, output freeing what it holds (with or
without the read-back) and one step of the soft side. ``tkn_cbm`` keeps its
tables as the RTL does: an owner code per slot, the ingest count with its
head and tail, the waiting FIFO, the decoder pair, the output queue, the
output slot, the held offer, the working-set owner and the grant register.
Ingest keeps its request register and the slot it holds. The model decides
everything from the registers at the start of the cycle, with these rules.

- The decoder starts on the oldest waiting codeword with the lowest free
  slot as its decision slot.
- Ingest raises its request from a register with the first beat of a hard
  codeword, unless it holds a slot or already asks for one, and keeps it up
  until the grant. A soft codeword asks for none.
- ``tkn_cbm`` gives the highest free slot to a pending request when it has
  no grant up, and raises the grant from a register in the next cycle, at
  the end of which ingest holds the slot. No slot is given to ingest
  without a request.
- Ingest holds a fourth beat until its slot is held. Every other beat,
  including every beat of a soft codeword, is taken in the cycle it is sent.
- Ingest is refused a slot when at most one slot is free and a codeword
  waits for an idle decoder.
- A codeword joins the waiting queue at its done and is seen there from the
  next cycle.
- A decision slot joins the output queue ahead of an ingest codeword of the
  same cycle.
- Output takes nothing in the cycle in which it frees a slot or the working
  set.
- The working set in ``OUTPUT`` is offered ahead of the hard queue while
  output holds nothing, and an offer that output is not ready for stays as
  it is until it is taken.

Ingest expects the second, third and fourth beats in turn, and the stream
can pause before any beat. A codeword gets its kind at its first beat in the
model, so ingest asks with that beat and a grant in the first cycle in which
``tkn_cbm`` can decide it reaches ingest in time for the fourth beat. The
RTL has the kind from its registered tag lookup two cycles after the first
beat and asks from the cycle after, and it holds the last beat of the first
column block (beat 7), so a grant there may come two cycles later without a
wait. A codeword cut after its request keeps the slot that the grant brings,
and ingest uses it for the next hard codeword. A codeword with an unknown
tag, an index outside the mask or an index already delivered takes a slot
like a hard one and is discarded at its end, so a hard codeword cut at its
last beat stands for it. Ingest
holds up to two slots, the one being filled and the one whose done has not
been sent. The done comes before the next good last beat of a hard codeword.

The soft side raises the grant request, is granted the set, sends the
centre read, takes its response after the read's last beat, and then
converts or, when the centre read was cut, releases the set one cycle
later. The decode and the read-back end after any number of cycles.
The model runs 4 numbered codewords and one use of the working set and then
starts again from reset. Every owner change of a cycle is applied in the
order of the RTL's statements, and a second change of the same slot in one
cycle is an error, because the RTL would resolve it silently. The model
checks exclusive ownership and that the owner codes agree with the tables,
slot contents, that no codeword is lost or duplicated, that the decoder
takes codewords in arrival order, that output holds one entry at a time,
that an offer stays until it is taken, that hard traffic passes a waiting
working set at most once, that ingest owns only the slot of its ended
codeword and the slot it asked for, that a grant answers a pending
request, that every codeword finishes, that the working set
returns to ``FREE``, and that the decoder never idles for two cycles in a
row while a codeword waits and a slot is free.

The rules above were taken from the ``tkn_cbm`` and ``tkn_ing`` RTL by
reading it. The proof of ``tkn_cbm`` below checks the same ownership and
offer properties on the RTL itself.

What the models leave out
-------------------------

- Tags, the request port and its priority of recovery over first reads, and
  reads of more than one page per die. The models therefore say nothing
  about how soon a soft read is sent, only about the slots and the output.
- Unknown tags and indices outside the mask, which ingest discards like a
  repeated index.
- A fault of a hard read and a failing result in the same run. With one
  stream fault on any read and failing results the model has 1,737,194
  states and runs past five minutes, so the hard-read faults and the
  soft-read faults are checked in separate runs.
- The recovery ladder beyond one re-read, and soft policies. A codeword
  still failing after its re-read goes to the soft step, which stands for
  the tracking read, the retry walk, valley search and the soft decode.
- Soft offset reads, since both models send the centre read only, and FAIL
  responses of soft reads in the cycle model, where a cut codeword stands
  for them. With one offset read as well, the cycle model with the
  registered grant ran past five minutes on a loaded machine, and an offset
  read ends in a conversion like the centre read's last step. The cycle model cuts a soft codeword at its second beat
  or later, never at its first, which ingest does not forward to
  ``tkn_sfb``.
- In the message model, the cycles between a codeword's last beat and its
  done, and the order of the soft result and the release of the set, which
  it takes as one step. The cycle model in turn leaves out recovery and
  lets the soft side make one step per cycle.
- The syndrome copy, the slot contents, the metadata and the column
  write pipeline of ingest.
- The wait of the soft side before it converts or frees the set. The RTL
  waits until ingest's soft busy flag is low and 4 more cycles have passed,
  and the cycle model releases the set one cycle after the cut read's
  response. ``top_soft_skid_slot_wait`` and the checkers of ``tkn_ing`` and
  ``tkn_rrs`` cover that wait instead.
- Policy ``hard``, invalid descriptors, write jobs and ring wrap. The ring is
  as large as the workload, so admission never waits for room.
- AXI errors, the drain bit and reset.
- Time. Durations are nondeterministic, so the models say nothing about the
  lag bound or throughput.

What the models found
---------------------

The rules below pass every run, so no state breaks ownership, slot or
working-set contents, codeword count or completion order, and every run
reaches its end. The variants show six faults that these rules prevent.

1. Without the slot-priority rule, ingest fills all four slots with codewords
   that need decoding while the decoder waits for a decision slot. The
   shortest trace needs two jobs and four codewords.
2. If output hands a failing result to ``tkn_rrs`` with a handshake that
   waits for a free recovery context, the block deadlocks. A failure of page 0
   takes the only context, and the context waits for page 0's other codeword.
   That codeword is queued at output behind a failure of page 1, and output
   cannot pass that failure on. With 8 contexts, nine pages with failures
   are enough.
3. If ingest and the decoder both take the lowest free slot, they take the
   same one in the cycle in which the decoder starts on a codeword while
   ingest's request is granted.
4. Without the hold on the last free slot, the two priority encoders pick
   that slot for both ingest and the decoder. The hold therefore also keeps
   the encoders apart.
5. If output served the hard queue first, two or more hard codewords would
   pass a working set that waits in ``OUTPUT``, and a steady hard stream
   would starve recovery. In the message model, page 0's second codeword
   fails its first read and its re-read while both codewords of page 1 are
   queued at output.
6. If the offer followed the working set's state without the hold, a clean
   codeword offered while output is not ready would be replaced by the
   working set in the cycle after ``lsd_cbm_done``, which breaks the
   handshake. The hold keeps the hard offer, so the set waits for exactly
   that one codeword.

Decisions for the specification
-------------------------------

Writing the models needed the following rules. The RTL follows each one.

- Ingest waits only at the last beat of the first column block of a
  codeword that is not a soft read, when its slot has not been granted yet
  because no slot is free or the only free slot is held for a waiting
  codeword's decision word. The last slot is held while a codeword waits for
  an idle decoder. Soft codewords never wait for a slot.
- No slot is granted to ingest ahead of its request. A granted-ahead slot
  can deadlock all four slots from reset (design review of the registered
  block boundaries, row 19).
- The decoder takes the lowest free slot and ingest the highest. Grants
  follow the slot state at the start of the cycle, so a slot freed in a
  cycle is granted from the next cycle on.
- A codeword joins the waiting queue at its done and the decoder can start on
  it from the next cycle. Ingest's done comes before the next codeword's
  good last beat, so ingest never holds more than two slots.
- When a decision slot and an ingest codeword join the output queue in the
  same cycle, the decision slot goes first.
- A codeword that ends before its registered tag lookup returns asks for
  no slot. Ingest keeps its slot through a discarded codeword, including one
  cut after its request, and uses it for the next hard codeword. The runs
  show that this does not block the decoder.
- The working set is offered ahead of the hard queue whenever output holds
  nothing, and an offer stays until output takes it, so a working set waits
  for at most one hard codeword.
- ``tkn_rrs`` accepts a result from output without waiting for a recovery
  context. A failing codeword is recorded per codeword, and a context takes
  it up later.
- Completion requests from ``tkn_rrs`` to ``tkn_reg`` wait only for the AXI
  port. Each request has an entry reserved at admission.
- A recovery context takes pages in job order. It takes a page once the page
  has a failing codeword and none of its codewords is still in flight (each
  is either failing, queued for a soft decode or has requested its
  completion). The re-read asks for every failing codeword of the page at
  once. The context stays with its page until every soft decode of the page
  has ended.
- ``tkn_rrs`` handles a read's response only after ingest has reported the
  outcome of the read's last delivered codeword. A re-delivery of an index
  that was not yet delivered intact is taken as that codeword's delivery.

Counterexamples and tests
-------------------------

Each counterexample is a case for a top-level test. The stimulus is what the
trace needs at the ports, and the expected result comes from the
specification.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Stimulus
     - Expected
     - Top-level test
   * - ``slots_no_priority``
     - Four or more codewords with a nonzero syndrome in a row while AXI
       writes are held back
     - ``s_rd_tready`` drops only while a codeword waits for its slot;
       every codeword completes in order
     - ``top_axi_backpressure``
   * - ``slots_blocking_report``
     - More pages with failures than recovery contexts, with a codeword of
       the oldest page queued behind them
     - Every codeword completes in job order
     - ``top_recovery_contexts_full``
   * - ``cbm_cycle_shared_encoder``
     - A slot request of ingest granted in the cycle in which the decoder
       starts on a codeword
     - No ``tkn_cbm`` checker error; every codeword completes
     - ``top_slot_collisions``, which places each first beat 0 to 24
       cycles after the previous last beat
   * - ``cbm_cycle_no_hold``
     - Three slots held (one waiting, two in the output queue or at output),
       the decoder idle and a slot request of ingest
     - No grant until the decoder has started; ``s_rd_tready`` low while
       the codeword waits for its slot
     - ``top_slot_collisions`` and ``top_axi_backpressure``
   * - ``slots_hard_first`` and ``cbm_cycle_hard_first``
     - A codeword that reaches the soft decode while a later job keeps two
       or more clean codewords queued at output
     - The soft working set is written after at most one of them
       (``a_sws_first`` of the ``tkn_cbm`` checker)
     - ``top_soft_hard_traffic``, and the ``tkn_cbm`` unit test's soft
       working-set test
   * - ``cbm_cycle_no_offer_hold``
     - A clean codeword offered to output with ``out_cbm_ready`` low in the
       cycle in which ``lsd_cbm_done`` arrives
     - The offer stays on the clean codeword until it is taken
       (``a_out_hold``), and the working set follows it
     - The ``tkn_cbm`` unit test's soft working-set test, whose random
       ``out_cbm_ready`` can reach this cycle; no cover point shows that it
       does

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, one target
each (``make formal-cbm`` and so on), and ``make ci`` runs the same targets.
Every proof is unbounded, so a pass holds for every cycle after reset. All
but one use the engine ``abc pdr``. ``formal-reg_cq`` is proved by
k-induction at depth 6 with ``smtbmc yices``, and the runner prints the
depth with its verdict. A proof that ends with a counterexample, an unknown
result or an error, or that runs past 1,800 seconds (``FORMAL_TIMEOUT``),
fails. The longest proofs have run past 15 minutes under the load of
``make ci``, which is why the limit is that high. The output of each run is
kept in ``build/formal/<proof>.log`` and its work folder beside it.

The recovery engine's proof runs as three tasks of one script
(``formal-rrs_eng_turns``, ``formal-rrs_eng_reserved`` and
``formal-rrs_eng_cpl``). Each task removes the other tasks' assertions and
checks the count of those it keeps, because PDR closes each group alone in
about a third of the time it needs for all of them together.

Every proof starts in reset and lets reset return at any cycle. The
harnesses read the RTL with ``read_slang`` and write each property as an
immediate assertion of one expression, checked at every clock edge out of
reset. The properties of ``tkn_cbm`` and ``tkn_rlt`` sit in checkers that
are bound into the unit, like the concurrent checkers in ``dv/checkers``.
The slot RAMs of ``tkn_cbm`` are replaced by a bank that returns zeros,
and the RAM of ``tkn_rlt`` by one whose read data is unconstrained, because
no proven property depends on data.

The neighbours of ``tkn_cbm`` follow their interface rules as assumptions:
ingest asks for a slot only while it holds no receiving slot and keeps the
request up until the grant, and sends a done only for a codeword it ended; the decoder
finishes only after a start; output frees only what it holds; and
``rrs_cbm_sws_release``, ``sfb_cbm_conv_done``, ``lsd_cbm_done`` and
``sfb_cbm_rb_done`` come only in the owner states that the microarchitecture
gives for them. For ``tkn_rrs_req`` the channel controller answers only a
tag that it was sent and has not answered yet, and ingest reports
deliveries only for such a tag. In the proof of ``tkn_rrs_eng`` an event
source holds its event until the engine takes it, an allocation names a
free context, and only the event that reserved the completion register
pushes a record. The context table is modelled in the harness and changes
only by the engine's write. For ``tkn_reg_cq``, admission stays within the
ring's room and the job limit, firmware moves ``CQ_HEAD`` only up to the
tail, each reserved record is offered by one source until it is taken, a
write response comes only after its burst, and the ring is cleared only
while it is idle. ``tkn_rlt`` and ``tkn_rrs_cpl`` have no assumption
besides the reset.

The wait bounds of the two round-robin arbiters are exact: with the bound
one lower, each proof fails with a trace.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Properties
   * - ``fifo_depth4`` to ``fifo_depth1``
     - ``tkn_fifo``, 2 bits wide, depths 4, 3, 2 and 1
     - No push when full, no pop when empty, count and ``out_valid`` follow
       a reference queue, ``in_ready`` exactly when there is room, and
       ``out_data`` is the oldest entry of the reference queue (data order)
   * - ``rst_sync``
     - ``tkn_rst_sync``
     - Reset out is asserted with reset in and is released at the second
       clock edge after reset in is released
   * - ``cbm``
     - ``tkn_cbm``, 4 slots, with its waiting FIFO
     - Every slot's owner code is legal and agrees with the ingest count,
       head and tail, the waiting queue (against a shadow queue), the
       decoder pair, the output queue and the output slot, with no slot
       twice in a queue; no push into a full waiting FIFO; grants go to
       free slots and never to one slot twice in a cycle; output holds one
       entry at a time; an offer stays until it is taken; hard traffic
       passes a waiting working set at most once
   * - ``rrs_cpl``
     - ``tkn_rrs_cpl``, 5 sources
     - One take per cycle, only of a valid source and only when the
       completion register is free or being taken; a take whenever a source
       is valid and the register is open; the register presents the record
       of the source taken and holds it until ``reg_rrs_cpl_ready``; a
       source that stays valid sees at most 4 takes of others before its own
   * - ``rrs_req``
     - ``tkn_rrs_req``, 32 tags, 8 contexts and the soft sequence
     - One grant per cycle, to a valid source, recovery reads ahead of
       first reads and programs, and a grant whenever a request waits, a
       tag is free and the request register is open; a request takes a free
       tag, which stays valid while the request waits and until its
       response has been handled; ingest's tag lookup is valid only for
       such a tag and never for the request still waiting; the request
       holds until the channel takes it; a recovery source that stays
       valid sees at most 8 grants of others before its own; the entry
       and delivery marks registered with the response's tag equal the
       tag table's in every cycle
   * - ``rrs_eng_turns``
     - ``tkn_rrs_eng``, 8 contexts, 6 event sources and the 8 run bits
     - A waiting event sees every other event of its class served at most
       once by the rotation (13 turns), and the rotation never loses two
       cycles in a row
   * - ``rrs_eng_reserved``
     - As above
     - The same two rules for events that may complete a codeword, served
       through the completion reservation
   * - ``rrs_eng_cpl``
     - As above
     - The completion register is never written while it holds a record
       that has not been taken
   * - ``reg_cq``
     - ``tkn_reg_cq``, a ring of 4 entries, 2 jobs of up to 2 codewords
     - ``CQ_TAIL``, the reserved index and the free count follow a reference
       ring; the entry at the tail is published as soon as its record is
       written, exactly once, and ``CQ_TAIL`` never passes an entry still to
       be written; a job is released with its last completion; each record
       write goes once to the entry of an accepted record as one two-beat
       burst; each response ends the write of an issued entry, and at most
       two writes are outstanding
   * - ``rlt``
     - ``tkn_rlt``, full size
     - One RAM user per cycle and the walk only in a sweep; only covered
       requests taken in a sweep; one update held, a second one taken only
       to be dropped by a commit sweep; an update waits only for the
       running sweep, is read in the cycle after its last cycle and written
       in the next, and is gone after its write; a lookup answers exactly
       two cycles later, with code 0 on a miss and a miss during a covering
       sweep; a request to an idle cache starts its sweep in the next cycle;
       commit sweeps start before flushes, flushes merge their dies, and
       aging and commit sweeps cover every die

This document gives no times for the proofs. Each proof is a target of
``make ci``, so a passing CI run means that every proof above was proved.

What the proofs leave out
-------------------------

- Data. The slot RAMs and the tracking RAM are stubs, so the proofs say
  nothing about what a slot or an entry holds. The Murphi models check slot
  contents, and the unit tests check both.
- The neighbours of ``tkn_cbm``, ``tkn_rrs_req``, ``tkn_rrs_eng`` and
  ``tkn_reg_cq``. Their interface rules are assumed, not proved, so a
  neighbour that breaks them is found only by simulation, through the bound
  checkers.
- The 515-cycle bound on a held tracking update. An unbounded proof of the
  counter did not converge within five minutes, so the proof checks the
  local rules that give the bound instead (an update waits only for the
  running sweep, is read right after its last cycle, and is written in the
  next). The fixed sweep lengths themselves are not proved.
- The 64-cycle service bound of the recovery engine. The proofs of
  ``tkn_rrs_eng`` prove the turns from which the architecture derives it,
  and the bound itself is asserted by the checker of ``tkn_rrs`` in every
  test. The side queues of ``tkn_rrs`` are not proved.
- The soft decode and the recovery contexts, which only the Murphi models
  and simulation check.
