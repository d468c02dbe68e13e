Model checking
==============

Two Murphi models check how the four hard slots of ``tkn_cbm`` pass between
ingest, the bit-flipping decoder, output and recovery, and how completions
reach the ring. The message model (``dv/murphi/slots_ownership.m``) follows
every codeword from admission to its published completion, with the units
exchanging slots and reports in any interleaving. The cycle model
(``dv/murphi/cbm_cycle.m``) follows the slot arbiter of ``tkn_cbm`` cycle by
cycle, with the stalls and bypasses of its RTL, where several requests meet
in one cycle. Both are written at the smallest size at which requests
collide.

Running the models
------------------

``make model`` runs every model and every variant with rumur (Debian package
``rumur``) and compiles each generated verifier with ``gcc -O2 -mcx16``. It
is not part of CI. Each run prints its verdict, its state count and its time,
and the run ends with a pass and fail count. A run fails when rumur reports
an error that was not expected, when a variant does not stop on its expected
error, or when a verifier runs past 300 seconds. The verifier output,
including every counterexample trace, is kept in ``build/murphi/<run>.log``.
Failing variants run on one thread, so that the trace is a shortest one.

.. list-table::
   :header-rows: 1

   * - Run
     - Model and constants
     - Expected result
     - States
     - Time on 2 cores
   * - ``slots_ownership``
     - Message model as written
     - No error
     - 89,794
     - 16 s
   * - ``slots_stream_faults``
     - ``STREAM_FAULTS=2``, ``RESULT_FAILURES=false``
     - No error
     - 289,222
     - 31 s
   * - ``slots_no_priority``
     - ``PRIORITY_RULE=false``
     - Deadlock
     - 3,403
     - below 1 s
   * - ``slots_blocking_report``
     - ``FAILURE_STORE=false``
     - Deadlock
     - 7,671
     - 1 s
   * - ``cbm_cycle``
     - Cycle model as written
     - No error
     - 127,099
     - 38 s
   * - ``cbm_cycle_hold_pending``
     - ``HOLD_PENDING=true``
     - No error
     - 100,883
     - 33 s
   * - ``cbm_cycle_shared_encoder``
     - ``INGEST_HIGH=false``
     - Two owners of one slot
     - 13
     - below 1 s
   * - ``cbm_cycle_no_hold``
     - ``PRIORITY_HOLD=false``
     - Two owners of one slot
     - 373
     - below 1 s

The whole ``make model`` took 190 s on two cores, generation and compilation
included, on a machine shared with other jobs.

Message model
-------------

Every unit keeps its own view of the slots it holds. ``tkn_cbm`` has the
free vector, the waiting queue and the output queue. Ingest has its slot,
the decoder its received and decision slots, and output the slot it drains.
A grant clears a free bit and records the slot in the receiving unit, so a
double grant shows up as a slot with two holders. Each slot also holds the
number of the codeword written into it. The decoder copies it from the
received slot to the decision slot when it finishes, and output compares it
with the codeword named by the queue entry. Free slots have their contents
undefined, which keeps the state space small and turns any read of a stale
slot into an error.

The channel controller keeps one read queue per die, with the requested,
sent and intact codewords of each read. ``tkn_rrs`` keeps, per codeword, the
first-step repeat, a failing flag and the recovery re-read count, plus one
recovery context. ``tkn_reg`` keeps each ring entry as idle, reserved,
written or answered, and the tail. A report that its receiver does not
expect is an error. This covers a failure for a codeword that is already
failing or complete, and a completion request for an entry that is not
reserved.

The size is 4 slots, 2 jobs of 2 codewords on 2 dies and 1 recovery context.
Each codeword has one first-step repeat and one recovery re-read. At the last
beat ingest routes a codeword as clean (output queue, which also stands for
erased), as needing decode (waiting queue) or as malformed. Output draws a
passing or failing result, where failing stands for a decode failure or a
CRC mismatch, and hands it to ``tkn_rrs``. Stream faults are malformed,
skipped and repeated codewords and FAIL responses. The default run has no
stream faults and lets any result fail. ``slots_stream_faults`` has two
stream faults and only passing results, so that a codeword can fail its
first step twice and reach recovery that way.

The model checks the following properties.

- Every hard slot has exactly one owner.
- An accepted codeword is in exactly one place (channel, ingest, a queue,
  the decoder, output or the failing set of ``tkn_rrs``) until its
  completion is requested, and nowhere after that.
- The slot that the decoder or output reads holds the codeword it expects.
- ``CQ_TAIL`` never passes an entry whose record write has no response.
- No state is stuck before every completion is published, and from every
  state every completion can still be published.

Cycle model
-----------

The cycle model has one rule per clock cycle. Its inputs are a first beat
offered on the stream, the last beat of the codeword being received (good or
discarded), the done of an ended codeword with its kind, the decoder
finishing, output finishing and output taking the next slot. ``tkn_cbm``
decides everything from the registers at the start of the cycle, as its RTL
does, with these rules.

- The decoder starts on the oldest waiting codeword with the lowest free
  slot as its decision slot.
- Ingest takes the highest free slot at a first beat, unless it still holds
  the slot of a discarded codeword.
- Ingest is refused a slot when at most one slot is free and a codeword
  waits for the decoder. The variant ``cbm_cycle_hold_pending`` also holds
  the last slot while ingest still holds a finished codeword, as an earlier
  form of the RTL did; every property holds either way, and the extra hold
  only lowers ``s_rd_tready`` for a few cycles.
- A codeword joins the waiting queue at its done and is seen there from the
  next cycle.
- A decision slot joins the output queue ahead of an ingest codeword of the
  same cycle. Output can take the next slot in the cycle in which it frees
  one.

Ingest holds up to two slots, the one being filled and the one whose done
has not been sent. The done comes before the next last beat. The model runs
8 codewords through the 4 slots and then starts again from reset. It checks
exclusive ownership, slot contents and that no codeword is lost or
duplicated, as above. It also checks that every codeword finishes and that
the decoder never idles for two cycles in a row while a codeword waits and a
slot is free.

The rules above were taken from the ``tkn_cbm`` RTL by reading it. The model
is not compared with the RTL by any tool.

What the models leave out
-------------------------

- Tags, the request port and its priority of recovery over first reads, and
  reads of more than one page per die.
- Unknown tags and indices outside the mask, which ingest discards like a
  repeated index.
- A stream fault and a failing result in the same run. Together they give
  988,364 states, so they are checked in separate runs.
- The recovery ladder beyond one re-read. A codeword still failing after its
  re-read completes at once, which stands for the later steps and the soft
  decode.
- In the message model, the cycles between a codeword's last beat and its
  done, which the cycle model covers. The cycle model in turn leaves out
  recovery and assumes that output always finishes, which the message model
  shows.
- The syndrome copy, the soft working set and its priority at output.
- Policy ``hard``, invalid descriptors, write jobs and ring wrap. The ring is
  as large as the workload, so admission never waits for room.
- AXI errors, the drain bit and reset.
- Time. Durations are nondeterministic, so the models say nothing about the
  lag bound or throughput.

What the models found
---------------------

The rules below pass every run, so no state breaks ownership, slot contents,
codeword count or completion order, and every run reaches its end. The
variants show four faults that these rules prevent, and one safeguard that
is not needed.

1. Without the slot-priority rule, ingest fills all four slots with codewords
   that need decoding while the decoder waits for a decision slot. The
   shortest trace needs two jobs and four codewords. This is the deadlock
   that the design review found for slow output.
2. If output hands a failing result to ``tkn_rrs`` with a handshake that
   waits for a free recovery context, the block deadlocks. A failure of page 0
   takes the only context, and the context waits for page 0's other codeword.
   That codeword is queued at output behind a failure of page 1, and output
   cannot pass that failure on. With 8 contexts, nine pages with failures
   are enough.
3. If ingest and the decoder both take the lowest free slot, they take the
   same one in the cycle in which the decoder starts on a codeword while a
   first beat needs a slot.
4. Without the hold on the last free slot, the two priority encoders pick
   that slot for both ingest and the decoder. The hold therefore also keeps
   the encoders apart.
5. The hold does not need to count a slot that ingest holds. With only
   waiting codewords counted, every property still holds. The extra term
   can only keep ``s_rd_tready`` low until the held codeword's done.

Decisions for the specification
-------------------------------

Writing the models needed the following rules. The microarchitecture
document states each one.

- ``s_rd_tready`` is low at a first beat that needs a slot when no slot is
  free, or when the only free slot is held for the decoder. The last slot is
  held while a codeword waits for the decoder. Finding 5 shows that holding
  it also while ingest holds a finished codeword is not needed, and the RTL
  does not.
- The decoder takes the lowest free slot and ingest the highest. Grants
  follow the slot state at the start of the cycle, so a slot freed in a
  cycle is granted from the next cycle on.
- A codeword joins the waiting queue at its done and the decoder can start on
  it from the next cycle. Ingest's done comes before the next codeword's last
  beat, so ingest never holds more than two slots.
- When a decision slot and an ingest codeword join the output queue in the
  same cycle, the decision slot goes first.
- Ingest keeps its slot through a discarded codeword and uses it for the next
  one. The runs show that this does not block the decoder.
- ``tkn_rrs`` accepts a result from output in every cycle, and its readiness
  never depends on a free recovery context. A failing codeword is recorded
  per codeword, and a context takes it up later.
- Completion requests from ``tkn_rrs`` to ``tkn_reg`` wait only for the AXI
  port. Each request has an entry reserved at admission.
- A recovery context takes pages in job order. It takes a page once the page
  has a failing codeword and none of its codewords is still in flight (each
  is either failing or has requested its completion). The re-read asks for
  every failing codeword of the page at once.
- ``tkn_rrs`` handles a read's response only after ingest has reported the
  outcome of the read's last delivered codeword. A re-delivery of an index
  that was not yet delivered intact is taken as that codeword's delivery.

Counterexamples and tests
-------------------------

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Top-level test
   * - ``slots_no_priority``: four codewords needing decode arrive while
       output is stalled
     - ``top_axi_backpressure``, which must include runs of four or more
       codewords with a nonzero syndrome while AXI writes are held back
   * - ``slots_blocking_report``: more pages with failures than recovery
       contexts, with a codeword of the oldest page queued behind them
     - ``top_recovery_contexts_full`` (not yet written)
   * - ``cbm_cycle_shared_encoder``: the decoder starts on a codeword in the
       cycle in which the next first beat needs a slot
     - ``top_slot_collisions`` (not yet written), which places each first
       beat the done latency plus one cycle after the previous last beat,
       with the ``a_owner_legal`` assertion of the ``tkn_cbm`` checker
   * - ``cbm_cycle_no_hold``: one free slot, a codeword waiting and a first
       beat that needs a slot
     - ``top_slot_collisions`` (not yet written) and
       ``top_axi_backpressure``
