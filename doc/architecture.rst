Takin-ECC microarchitecture
===========================

Takin-ECC runs on one 80 MHz clock with one active-low asynchronous reset,
released through ``tkn_rst_sync``. Eleven units share the work, and every
one of them is in the RTL and wired at the top level. The README's
known-issues list says where a unit still departs from this document or
from the specification.

Block diagram
-------------

::

   APB4 ──► tkn_reg ◄──────── AXI4 master (64-bit) ───────► memory
              │  ▲ descriptors, completions, tables            ▲
              ▼  │                                             │ data, metadata,
           tkn_rrs ──► request port ──► channel controller      │ bin spill
              │  ▲  ◄── responses ◄──        │                  │
              │  │                   16-bit AXI4-Stream         │
           tkn_rlt                           ▼                  │
                      tkn_ing ──► tkn_cbm (4 hard slots) ──► tkn_out
                         │           │   ▲       │  ▲
                         │           ▼   │       │  │
                         │         tkn_bfd       │  │
                         ▼                       ▼  │
                      tkn_sfb ──► tkn_lsd (APP = soft working set) ◄─► tkn_cnu
   64-bit AXI4-Stream ──► tkn_enc ──► 16-bit AXI4-Stream ──► channel controller

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``tkn_reg``
     - APB4 registers and interrupt, descriptor fetch, admission with
       completion-entry reservation, 32-entry job table, completion record
       writes with in-order ``CQ_TAIL``, shadowed tables, AXI arbitration for
       every client
   * - ``tkn_rrs``
     - Request port and the 32-entry tag table, first reads, responses,
       first-step repeats, completion decisions; later the recovery ladder
       for up to 8 pages
   * - ``tkn_ing``
     - Tag lookup, codeword split and stream checks, descrambling, raw ones
       count, slot writes, syndrome and syndrome weight on the fly
   * - ``tkn_cbm``
     - Four hard slots, their owners and metadata, decoder dispatch, output
       queue
   * - ``tkn_bfd``
     - Column-serial gradient bit flipping, one 128-bit column block per
       cycle, at most 8 iterations
   * - ``tkn_out``
     - CRC check, AXI writes of sector and metadata, erased and failed
       codeword handling, statistics counters
   * - ``tkn_sfb``
     - Bin building from soft reads, bin spill and read-back, per-bin
       counters
   * - ``tkn_lsd``
     - Layered schedule, APP memory, V2C FIFO, two 128-lane shifters, hazard
       scoreboard, early stop
   * - ``tkn_cnu``
     - 128 check-node lanes, compressed message memories
   * - ``tkn_rlt``
     - Read-level tracking cache of 1,024 entries
   * - ``tkn_enc``
     - CRC insertion, dual-diagonal encoding, scrambling

Internal interfaces
-------------------

``rtl/top/tkn_top.v`` connects the units. Every pulse lasts one cycle, and
every valid/ready pair follows the AXI handshake rules.

.. list-table::
   :header-rows: 1

   * - Interface
     - Signals (prefix)
     - Rule
   * - Admission
     - ``reg_rrs_job_*``
     - One transfer per admitted valid descriptor, with the job-table index
   * - Job-table lookups
     - ``rrs_jt_id``, ``ing_jt_id``, ``out_jt_id``
     - Combinational reads of the job table, valid while the job is in
       flight; ``ing_jt_id`` comes from an ingest register. The descriptor
       address for ``out_jt_id`` (``jt_out_desc_addr``) comes from a register
       of ``tkn_reg`` one cycle after the job is presented
   * - Completion requests
     - ``rrs_reg_cpl_*``
     - Exactly one per codeword of every admitted job
   * - Output AXI clients
     - ``out_reg_ar_*``, ``out_reg_aw_*``, ``out_reg_w_*``
     - Bursts of at most 16 beats that never cross 4 KB; responses in order
       per client
   * - Tag lookup and delivery
     - ``ing_rrs_tag``, ``rrs_ing_tag_*``, ``ing_rrs_dlv_*``
     - ``ing_rrs_tag`` comes from a register and ``rrs_ing_tag_*`` is
       registered in ``tkn_rrs``, so a result describes the tag presented one
       cycle before. A tag is valid from its request until its response;
       delivery marks a codeword that passed every stream check
   * - Slots
     - ``ing_cbm_req``, ``cbm_ing_grant``, ``ing_cbm_*``
     - Registered request and grant; ingest holds one slot and keeps it
       through discarded codewords
   * - Syndrome
     - ``ing_bfd_syn``
     - Stable for at least 4 cycles after the codeword's done pulse
   * - Decoder
     - ``cbm_bfd_*``, ``bfd_cbm_*``
     - Copy or recompute start; two-cycle slot reads; done after the last
       decision write
   * - Output queue
     - ``cbm_out_*``, ``out_cbm_*``
     - Arrival order; output owns one slot at a time
   * - Outcomes
     - ``out_rrs_res_*``
     - Exactly one per codeword that reached output

Soft path, recovery and write path interfaces
---------------------------------------------

The units of the soft path, the recovery ladder, the tracking cache and the
write path meet at the signals below. A name ending in ``_valid`` pairs with
the ``_ready`` of the same group and follows the AXI handshake rules. A signal
without a ready is a one-cycle pulse, and its data signals are valid in the
same cycle. Widths come from ``rtl/include/tkn_defs.vh``.

Soft working set
~~~~~~~~~~~~~~~~

The soft working set is the APP memory of ``tkn_lsd``, 145 words of 896 bits
(128 lanes of ``TKN_APP_W`` = 7 bits, lane ``k`` in bits ``7k+6`` to ``7k``).
``tkn_cbm`` keeps its owner in ``cbm_sws_owner`` and ``tkn_lsd`` steers the
memory's ports by it.

.. list-table::
   :header-rows: 1

   * - Owner
     - Code
     - Port user
     - Entered on
   * - ``FREE``
     - 0
     - none
     - reset, ``sfb_cbm_rb_done``, ``out_cbm_free`` without read-back, or
       ``rrs_cbm_sws_release`` in ``BUILD`` (centre read failed, no decode)
   * - ``BUILD``
     - 1
     - ``tkn_sfb`` (soft reads, conversion)
     - ``rrs_cbm_sws_valid && cbm_rrs_sws_ready``
   * - ``DECODE``
     - 2
     - ``tkn_lsd``
     - ``sfb_cbm_conv_done``; ``tkn_cbm`` pulses ``cbm_lsd_start``
   * - ``OUTPUT``
     - 3
     - ``tkn_out`` through ``tkn_cbm``
     - ``lsd_cbm_done``; the set joins the output queue ahead of hard slots,
       behind at most the one hard slot already offered to ``tkn_out``,
       which stays offered
   * - ``READBACK``
     - 4
     - ``tkn_sfb``
     - ``out_cbm_free`` with ``out_cbm_free_rb``; ``tkn_cbm`` pulses
       ``cbm_sfb_rb_start``

While ``BUILD``, an APP word holds the bin in bits 2:0 of each lane (bit 2
``h``, bits 1:0 the level) and the staging bit in bit 3. After conversion each
lane holds the 7-bit two's-complement APP value, and the sign bit (bit 6) is
the hard decision.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Rule
   * - Grant
     - ``rrs_cbm_sws_valid``, ``cbm_rrs_sws_ready``, ``rrs_cbm_sws_job``,
       ``rrs_cbm_sws_cw``, ``rrs_cbm_sws_code``
     - Ready only while ``FREE``; the job, codeword and centre offset code
       travel with the set to the output queue
   * - Builder port
     - ``sfb_lsd_app_rd_en``, ``sfb_lsd_app_rd_col``, ``lsd_sfb_app_rd_data``
       (896), ``sfb_lsd_app_wr_en``, ``sfb_lsd_app_wr_col``,
       ``sfb_lsd_app_wr_data`` (896)
     - Read data two cycles after ``rd_en``; honoured in ``BUILD`` and
       ``READBACK`` only; a read and a write of one column in one cycle
       return the old word
   * - Decode
     - ``cbm_lsd_start``, ``lsd_cbm_done``, ``lsd_cbm_done_ok``,
       ``lsd_cbm_done_iters``
     - One done per start
   * - Output port
     - ``cbm_lsd_rd_en``, ``cbm_lsd_rd_col``, ``lsd_cbm_rd_sign`` (128)
     - Hard decisions of one column, two cycles after ``rd_en``;
       ``tkn_cbm`` registers the read on its way in and the data on its way
       out, and returns them on ``cbm_out_rd_data`` four cycles after the
       read of ``tkn_out``, the same latency as a hard slot
   * - Output entry
     - ``cbm_out_soft``, ``out_cbm_free_rb``, ``out_rrs_res_soft``
     - ``cbm_out_soft`` marks the soft working set in the output queue (kind
       ``DECODE``, ``cbm_out_dec_ok`` from the decoder); ``out_cbm_free_rb``
       with ``out_cbm_free`` asks for the read-back (decode succeeded and the
       CRC matched)
   * - Read-back
     - ``cbm_sfb_rb_start``, ``sfb_cbm_rb_done``
     - One done per start

Soft reads and bins
~~~~~~~~~~~~~~~~~~~

Ingest never gives a soft read a hard slot. It forwards every soft codeword
that passes the tag and index checks to ``tkn_sfb`` and drops no beat for it,
so ``tkn_sfb`` must take a column block every 8 cycles.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Rule
   * - Tag lookup
     - ``rrs_ing_tag_pair`` (2)
     - Pair index of a soft read's tag: 0 for the centre read, ``k`` for
       both reads of pair ``k``
   * - Soft stream
     - ``ing_sfb_start``, ``ing_sfb_pair``, ``ing_sfb_col_valid``,
       ``ing_sfb_col``, ``ing_sfb_col_data`` (128, descrambled),
       ``ing_sfb_end``, ``ing_sfb_end_good``
     - ``start`` for the first beat, after the ingest pipeline (the
       registered tag lookup included) and before the first column block;
       column blocks in order 0 to 144, each after its 8th beat; ``end`` once per codeword, after its last column
       block or at the beat where it was cut, with ``good`` set only for a
       codeword delivered intact
   * - Conversion
     - ``rrs_sfb_conv_valid``, ``sfb_rrs_conv_ready``, ``rrs_sfb_conv_lut``
     - Sent only after the response to the last soft read of the sequence
       and after ``tkn_rrs`` has seen ``ing_sfb_end`` for every soft read
       that ingest forwarded (see the soft sequence below); ``tkn_sfb`` reads the LLR table, folds the staging bits,
       spills the bins, writes the LLRs with ``SCRATCH`` latched at this
       handshake and then pulses ``sfb_cbm_conv_done``. The ready comes from
       a flop. It drops after the handshake and stays low until
       every spill write of the previous conversion has been answered, and
       it follows the owner and the soft reads one cycle late. The
       conversion is therefore never requested in the cycle after a release
       of the working set, and a soft read that starts in the cycle of the
       handshake is not taken
   * - Read-back result
     - ``sfb_rrs_rb_valid``, ``sfb_rrs_rb_corr``, ``sfb_rrs_rb_missing``
     - One per read-back; ``corr`` is the corrected-bit count, 0 when
       ``missing`` is set
   * - AXI client
     - ``sfb_reg_aw_*``, ``sfb_reg_w_*``, ``reg_sfb_b_*``, ``sfb_reg_ar_*``,
       ``reg_sfb_r_*``
     - The same signals and rules as the output unit's client
   * - LLR table read
     - ``sfb_llr_rd_en``, ``sfb_llr_rd_idx`` (3), ``reg_llr_rd_data`` (32)
     - One read of the active table of the conversion, in the cycle after
       the handshake. ``tkn_sfb`` loads the answer into its own table
       register in the next cycle and issues the first column's APP read
       after that
   * - Settings and counters
     - ``reg_scratch_addr``, ``reg_sfb_bin_clear``,
       ``reg_sfb_bin_idx`` (4), ``sfb_reg_bin_data`` (32)
     - Index ``b`` reads ``BIN_BITS[b]``, ``8 + b`` reads ``BIN_FLIPS[b]``,
       from a register of ``tkn_sfb`` one cycle after the index

Recovery, tracking and tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Rule
   * - Retry table to the sequencer
     - ``rrs_retry_rd_en``, ``rrs_retry_rd_idx``,
       ``reg_retry_rd_data`` (56), ``reg_retry_commit_pending``,
       ``rrs_retry_commit_take``, ``reg_retry_commit``
     - One entry of the active table per cycle, back in the next cycle.
       ``tkn_rrs`` takes a pending commit with a one-cycle pulse only while
       its table unit runs no operation; ``reg_retry_commit`` pulses in the
       next cycle, when the active table has changed
   * - Settings to the sequencer
     - ``reg_rr_split``, ``reg_page_levels``, ``reg_soft_delta``
     - Register values as the register map gives them
   * - Learned sets
     - ``reg_rrs_learned_idx`` (4), ``rrs_reg_learned_data`` (32), and
       ``rrs_reg_learned`` (8 x 56) until ``tkn_reg`` reads the port
     - The index holds the die in bits 3:1 and selects ``LEARNED_HI`` with
       bit 0; the word is in a register of ``tkn_rrs`` in the next cycle
   * - Tracking lookup
     - ``rrs_rlt_lu_valid``, ``rlt_rrs_lu_ready``, ``rrs_rlt_lu_die``,
       ``rrs_rlt_lu_row``, ``rlt_rrs_lu_resp``, ``rlt_rrs_lu_hit``,
       ``rlt_rrs_lu_code``
     - One ``resp`` per accepted lookup, in order, at most 4 cycles later
   * - Tracking update
     - ``rrs_rlt_up_valid``, ``rlt_rrs_up_ready``, ``rrs_rlt_up_die``,
       ``rrs_rlt_up_row``, ``rrs_rlt_up_code``
     - Accepted updates are applied or dropped as the specification's
       ordering rules say. No outcome of the sequencer waits for
       ``rlt_rrs_up_ready``: each context keeps its one pending update
   * - Tracking control
     - ``reg_rlt_shift``, ``reg_rlt_flush``, ``reg_rlt_flush_die``,
       ``reg_rlt_age_period``, ``reg_rlt_age_now``, ``rlt_reg_busy``
     - ``reg_retry_commit`` starts the commit sweep; ``busy`` is high while
       any sweep runs or waits

Write path
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Rule
   * - Page start
     - ``rrs_enc_valid``, ``enc_rrs_ready``, ``rrs_enc_job``, ``rrs_enc_tag``,
       ``rrs_enc_row``
     - Sent after the program request was accepted on the request port, in
       admission order of write jobs
   * - Page end
     - ``enc_rrs_done_valid``, ``enc_rrs_done_job``, ``enc_rrs_done_bad`` (8)
     - After the last beat of codeword 7 on the channel write stream;
       ``bad`` marks misframed sectors. The job completes only when both this
       and the program response have arrived, in either order
   * - Host error
     - ``enc_reg_host_err``
     - One pulse per misframed sector

Soft sequence inside the sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tkn_rrs`` runs one soft sequence at a time in ``tkn_rrs_soft``. A recovery
context that reaches the soft step, or a job with a soft policy, queues one
request per failing codeword, and the queue is served in request order.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Rule
   * - Start
     - ``lad_soft_valid``, ``soft_lad_ready``, ``lad_soft_ctx``,
       ``lad_soft_job``, ``lad_soft_cw``, ``lad_soft_die``, ``lad_soft_row``,
       ``lad_soft_ptype``, ``lad_soft_code``, ``lad_soft_offsets``,
       ``lad_soft_pairs``, ``lad_soft_lut``, ``lad_soft_reads``
     - ``offsets`` is the centre set copied by the context, ``reads`` the
       codeword's reads so far
   * - Requests
     - ``soft_req_valid``, ``soft_req_ready``, ``soft_req_job``,
       ``soft_req_die``, ``soft_req_row``, ``soft_req_ptype``,
       ``soft_req_mask``, ``soft_req_offsets``, ``soft_req_pair``, and the
       response ``soft_rsp_valid``, ``soft_rsp_fail``, ``soft_rsp_dlv``
     - One soft read outstanding at a time; the response carries whether the
       codeword was delivered intact
   * - End
     - ``soft_lad_done_valid``, ``soft_lad_done_ctx``, ``soft_lad_done_cw``,
       ``soft_lad_done_kind``, ``soft_lad_done_iters``,
       ``soft_lad_done_corr``, ``soft_lad_done_missing``,
       ``soft_lad_done_bus_err``, ``soft_lad_done_reads``,
       ``soft_lad_done_fail``
     - ``kind`` is written (recovered), decode failed, CRC mismatch or no
       decode (centre read failed or no cap left); ``fail`` notes a FAIL or an
       undelivered soft read
   * - Working set and outcome
     - ``rrs_cbm_sws_*`` and ``rrs_cbm_sws_release``, ``rrs_sfb_conv_*``,
       ``soft_res_valid``, ``soft_res_kind``, ``soft_res_iters``,
       ``soft_res_bus_err`` (the output unit's outcome of the working set),
       ``sfb_rrs_rb_*``, ``reg_soft_delta``, ``reg_page_levels``
     - The sequence latches ``SOFT_DELTA`` and ``PAGE_LEVELS`` at its start
       and releases the working set itself only when no decode runs
   * - Ingest
     - ``ing_sfb_start``, ``ing_sfb_end`` (the flops that ``tkn_ing`` sends
       to ``tkn_sfb``), ``ing_rrs_soft_busy``
     - A forwarded soft read is open from its start to its end. The busy
       flag is a flop of ``tkn_ing`` that is high while ingest may hold a
       beat of a soft read. The sequence settles before it converts or
       releases, as described below

After the response to its last soft read, or to a soft read that failed, the
sequence settles. It waits until no forwarded soft read is open,
``ing_rrs_soft_busy`` is low and 4 further cycles have passed with neither
the busy flag nor ``ing_sfb_start`` nor ``ing_sfb_end``. Only then does it
request the conversion, or pulse ``rrs_cbm_sws_release`` when the centre
read failed. The response alone is not enough, because it may come as soon
as the last beat is in the skid buffer of ingest, and that beat can wait
there behind the last beat of a hard codeword that waits for a hard slot.
``tkn_ing`` therefore raises its busy flag, one cycle after the cause, for
every beat in the skid buffer that opens a codeword (its kind is unknown
until the tag lookup), for a first beat before its lookup, for every beat of
a forwarded soft codeword from the skid buffer to the last beat stage, and
for its start and end pulses. The 4 cycles cover the write of the last
merged column, which ``tkn_sfb`` makes up to 4 cycles after the end. The
owner leaves ``BUILD`` in the cycle after the release, so an early release
would let that write, or a read that ingest had not yet started, reach a
working set that is no longer being built. The checker of ``tkn_ing``
asserts that the busy flag is high from the cycle after the first beat of
every forwarded soft read sits in the skid buffer to the cycle after its end,
and low once ingest holds no beat. The checker of ``tkn_rrs_soft`` asserts
that a release or a conversion request follows a cycle with the busy flag
low, that a release comes at least 4 cycles after the last end with no read
open, and that every forwarded soft read starts and ends while the sequence
holds the working set.

Buffers and ownership
---------------------

Each hard slot is a 145 x 128-bit one-read one-write RAM and has exactly one
owner: free, ingest, waiting, decoder received word, decoder decision word,
output queue or output. Ingest asks for a slot once its tag lookup says that
a codeword is hard, and gets it through a registered request and grant
within the codeword's first column block. At the last beat the slot goes to
the output queue (erased or clean) or waits for the decoder.

The decoder takes the oldest waiting codeword together with a free slot for
its decision word, so it needs no memory of its own. When it finishes, the
received slot is freed at once and the decision slot joins the output queue.
A freed slot goes to a waiting codeword's decision word before it goes to
ingest. Without that rule, slow output lets ingest fill all four slots with
codewords that wait for a decision slot that never comes; the Murphi model in
``dv/murphi`` shows that deadlock when the rule is removed. With the rule,
the decoder is never idle while a codeword waits and a slot is free, and the
output unit, whose progress depends only on the AXI port, eventually drains
every queued slot.

Both grants are decided from the slot states at the start of a cycle, and a
slot freed in a cycle can be granted from the next one. The decoder takes
the lowest-numbered free slot and ingest the highest. When exactly one slot
is free and a codeword waits for the decoder, that slot is held for the
decoder, so the two are never given the same slot. When a decision slot and
an ingest slot join the output queue in the same cycle, the decision slot
goes first.

No slot is granted to ingest ahead of its request. Ingest raises
``ing_cbm_req`` from a register in the cycle after its registered tag
lookup has returned, which is the codeword's fourth beat at full rate, and
only for a hard codeword that is still open while it holds no slot. The
request stays up until the grant. ``tkn_cbm`` decides the grant from the
request and the slot states at the start of a cycle, gives the slot to
ingest at the end of that cycle and raises ``cbm_ing_grant`` from a register
for one cycle. It grants nothing in the cycle in which its grant is up, so
one request gets one slot. A slot that output frees while ingest asks and a
codeword waits for an idle decoder therefore goes to the decision word
first. A slot granted ahead of the request would not. With slots granted
ahead after reset and a fresh one granted at the first codeword's last
beat, before that codeword reaches ``tkn_cbm``, the codeword waits for a
decision slot with none free while the next codewords fill the slots that
ingest already holds, and ``s_rd_tready`` stays low for good.

Beats enter ingest through a two-entry skid buffer, and ``s_rd_tready``
comes from a register. It is high in a cycle when the buffer held at most
one beat after the edge before, so a beat taken while it is high always
finds room, and at full rate the buffer holds one beat and the stream moves
one beat per cycle. The beat pipeline waits at the last beat of a hard
codeword's first column block (beat 7) until the slot is held. With a grant
in the first cycle in which ``tkn_cbm`` can decide it, the slot is held at
beat 5, so a grant may come up to two cycles later without a wait. While
the pipeline waits, the buffer fills and ``s_rd_tready`` drops in the next
cycle, so it drops only when no slot is free or the only free slot is held
for a waiting codeword's decision word.

The recovery sequencer accepts every outcome from the output unit without
waiting for a recovery context. Only the completion path to ``tkn_reg``,
which waits for the AXI port, can hold it. It processes a read's response
one cycle after accepting it. Ingest makes a codeword's delivery mark two
cycles after ``s_rd_tready`` took its last beat (one in the skid buffer,
one in the first stage), and the response comes one cycle after that beat
at the earliest, so the mark is still seen.

Output drains a slot in about 400 cycles against the 1,160 cycles that
ingest needs for one codeword. ``s_rd_tready`` stays high while the
decoder's lag stays below about 750 cycles (1,160 minus the drain time).

Syndrome alignment
------------------

The hard path keeps each 128-bit syndrome row in the alignment of the last
column, in column order, that touches it. When a column is folded in,
each of its rows is first rotated from the frame of the row's previous column
into the frame of this column, and the column block is then XORed in without
rotation. A full pass leaves every row in its last column's frame again, so
ingest and the decoder share one convention and the syndrome passes from one
to the other without rotation. The rotation amounts are constants of the code
and come from ``rtl/include/tkn_code.vh``. The decoder loop therefore holds
four rotators instead of eight.

Bit-flipping loop
-----------------

The decoder evaluates one column block per cycle. The received and decision
blocks are read two cycles ahead from the slots, and the decision block is
written back two or three cycles later. In the loop cycle the column's rows
are selected from the syndrome register, rotated into the column's frame,
counted per bit, compared with the iteration's threshold, and XORed with the
flip vector before they are written back. The loop is the one deliberate
single-cycle feedback path of the design.

The syndrome weight is kept beside the loop in a pipeline that counts the
change of each updated row. The weight after column block 129 selects the
next iteration's threshold, which leaves the 15 parity columns of the pass as
pipeline time, so iterations follow each other with no bubble. An iteration
is 145 cycles and 8 iterations fit the 1,160 cycles of one codeword on the
stream.

Soft information builder
------------------------

``tkn_sfb`` builds the bins in the APP memory by read-modify-write, one
column block every 8 beats. A read's disagreements first go to a staging bit
of each word and are folded into the level on the next pass, and only if the
read passed the stream checks. A malformed read can still overwrite the
staging bits of the columns it reached before it failed, so ``tkn_sfb``
records the highest column that malformed reads have overwritten since the
last good read. The next pass, or the conversion, discards the staging bits up
to that column and folds the rest with the good read's pair index, so the
good read keeps its disagreements in the columns the bad read never reached.

The builder drives the APP read enable and column from flops, computes bins,
LLRs and the staging fold when the read data returns, and registers the write
enable, column and data one stage later. A column block's write therefore
reaches the macros 5 cycles after its read, and column blocks arrive at least
8 cycles apart, so no bypass between merges is needed.

Layered soft decoder
--------------------

In the read phase of a layer, one circulant per cycle is read from the APP
memory, rotated into check alignment by the first shifter, and the old check
message is subtracted. The old message is rebuilt from the row's stored min1,
min2 and index and the edge's stored sign. The 6-bit variable message and the
old APP sign go into the V2C FIFO, and, in sign-magnitude, to the 128 check
lanes, which keep min1, min2, index and the sign product. After the last
circulant the lanes scale by 0.75 and store the row data and edge signs. The
write phase pops the FIFO, adds the new message, clips to 7 bits, rotates
back through the second shifter and writes the APP memory while the next
layer's read phase runs. The generated layer order puts columns shared with
the next layer early and columns shared with the previous layer late, and a
scoreboard stalls a read only when its column still has a write in flight.
The APP memory is built as 7 slices of 128 bits, each of 4 macros with its
own port registers, bypass, read register and read steering, so that no net
drives the address and enable pins of more than 4 macros.
A layer's flag result is applied only after the previous layer's last APP
write, and all 15 flags are tested only then, so that an overlapped schedule
stops exactly where the strictly ordered one does.
Pipeline registers split the variable and check loop. The check lanes,
the sign-magnitude message storage with two's-complement conversion and
clipped sums in the variable units, and the split feedback loop follow the
partially parallel decoder of "A 480Mb/s LDPC-COFDM-Based UWB Baseband
Transceiver" (ISSCC 2005, paper 24.2, the LDPC decoder of Figure 24.2.2).
The 0.75 scaling and the Z-lane update over circulants with one edge per
check-variable pair follow "OFDM and SOQPSK Transceiver Hardware
Implementation with Preliminary Results" (International Telemetering
Conference, section 5, LDPC Decoder).

Recovery ladder
---------------

The 8 recovery contexts are entries of one context table
(``tkn_rrs_ctx``), and one pipelined sequencing engine (``tkn_rrs_eng``
with its rule ``tkn_rrs_rule`` and the conditions ``tkn_rrs_cond`` that the
rule reads) applies the ladder to them. ``tkn_rrs_lad`` holds these together
with the units the engine drives. The table holds plain flops with the engine's
write port, a second write port for the settings sampled at each response,
and read multiplexers, and no logic per entry beyond write enables and the
reset of its control fields. Every change
of an entry is one pass of the engine: it takes one event, reads the entry of
that event's context, applies the ladder rule of the specification and writes
the entry back. A page of an ``auto`` job takes a context only after its
first step has ended with a failing codeword. Until then ``tkn_rrs_hard``
runs its first step and keeps the first-step results of its failing
codewords in one of 24 first-step entries (``TKN_JOBS - TKN_RCTX``), which
the allocation copies into the context. An age matrix among the entries,
written at each first read, picks the oldest page whose first step has
failed, and the entry chosen is held until the allocation takes it. Jobs
with a soft policy wait for a context in their own queue of job ids in
``tkn_rrs``, which is served only while no page waits.

The other units of ``tkn_rrs`` serve the engine. ``tkn_rrs_reqq`` queues the
contexts' read requests and ``tkn_rrs_req`` arbitrates the request port with
recovery ahead of first reads and keeps each tag's owner. ``tkn_rrs_table``
expands offset codes, walks the retry table, keeps the walks' tried sets,
takes retry commits between its operations and holds the learned sets.
``tkn_rrs_track`` makes the tracking lookups, keeps
one pending tracking update per context and notes commits and flushes that
make an update stale. ``tkn_rrs_softq`` orders the contexts that reach the
soft step and starts one soft sequence at a time in ``tkn_rrs_soft``.
``tkn_rrs_valley`` is the valley arithmetic (comparators only) inside the
rule. ``tkn_rrs_hard`` runs the first step of ``hard`` and ``auto`` jobs, ``tkn_rrs_wr``
the write jobs and ``tkn_rrs_cpl`` the completion port.

Context table
~~~~~~~~~~~~~

Fields marked "no" take no reset. Each is written before it is read: at
allocation, when its step starts, or together with the mask bit that makes
it valid (``best_known`` for the best reads).

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Content
   * - ``busy``, ``run``
     - 2
     - yes
     - Context in use, context needs a pass without an event
   * - ``state``, ``step``, ``kind``
     - 3 + 4 + 3
     - yes
     - Ladder state and step, kind of the read in flight
   * - Read flags
     - 10
     - yes
     - Repeat taken, response seen and its FAIL, soft centre prepared,
       tracking set made and still kept, valley done, level valid, centre
       fixed, pilot probe outcome seen
   * - ``fail``, ``got``, ``rfail``, ``crcmis``, ``last_bf``, ``best_known``
     - 6 x 8
     - yes
     - Per-codeword masks: failing, outcome of the read in flight seen,
       read failure, CRC mismatch, last decode by ``tkn_bfd``, best read kept
   * - ``reads``
     - 8 x 5
     - yes
     - Reads per codeword
   * - ``job``, ``die``, ``row``, ``ptype``, ``lut``, ``pairs``
     - 39
     - no
     - Page, written at allocation
   * - ``levels``, ``retry_max``, ``probes4``, ``vstep``
     - 20
     - no
     - ``PAGE_LEVELS`` and ``RR_SPLIT`` fields latched when a step starts
   * - Settings at the latest response
     - 21
     - yes
     - ``RETRY_MAX``, ``PROBES`` = 4, ``STEP``, ``TRACK_EN`` and the page
       type's levels, sampled in the cycle after each response to the
       context is accepted and taken by the next tracking, retry or valley
       step. The field is written beside the engine, so a response that
       waits in the engine's queue keeps the values of its own cycle
   * - ``rd_mask``, ``dlv``
     - 2 x 8
     - no
     - Mask of the read in flight and its delivered codewords
   * - Codes and indices
     - 34
     - no
     - Tracking code, retry entry, centre code, pilot, valley level, soft
       codeword, table operation and its code and purpose
   * - ``last_iters``
     - 8 x 5
     - no
     - Iterations of each codeword's last decode, written at allocation
   * - Best read
     - 8 x 31
     - no
     - Per codeword: offset code (5), syndrome weight (11), raw ones (15)
   * - Tried count and best slots
     - 4 + 8 x 4
     - no
     - Retry reads of the walk so far, and per codeword the tried-set slot
       of a best read at a retry entry
   * - Best offsets
     - 8 x 56
     - no
     - Per codeword: the full set of the best read, in the default and
       ``TKN_RLT=0`` builds only
   * - Valley point
     - 77
     - no
     - Point, previous ones and its flag, smallest difference and its
       interval, measured flag, probe offset, base and probe ones
   * - ``work``, ``alt``
     - 2 x 56
     - no
     - Working set and alternate set
   * - Total
     - 1,180
     -
     - 9,440 flops for 8 contexts, 110 of each entry reset; 732 and 5,856
       with ``TKN_SOFT=0``

A context is in use from its allocation until a pass finds all its codewords
completed with no read in flight. Its read in flight ends only with the
response and the outcomes of the delivered codewords, so a late response can
never reach a new page. A context is not reused while its tracking update
waits in ``tkn_rrs_track``. A context asks for a table or lookup result only
between reads, so no outcome of its own can arrive while it waits for one;
the checker of ``tkn_rrs`` asserts this.

Best reads
~~~~~~~~~~

A codeword's best read is kept as the code of its set, with its syndrome
weight and ones count. The first read is code 17. A retry read is its entry,
and a tracking read is kept as the tracking set itself (an internal code 18)
with its code and full set, whatever offsets it sent, because the code it came
with can change meaning when another page of the die writes the learned set.
Probes and the final valley read are never tried sets.

Every set that a context keeps is a full set of seven offsets, as its table
operation read it, and every consumer applies its own levels: the request
port masks a hard read's set with the step's latched ``levels`` in
``tkn_rrs_lad``, the soft sequence masks its centre with the levels it
latched, and the completion record of a success masks the same way, so a
record reports what the request sent.

The soft centres take the full sets of the best reads, so the context keeps
them beside each code (``best offsets``), written in the pass that takes the
best read. A centre is then copied into ``work`` without a table operation,
however many commits were taken while the codeword waited for the soft
decoder. The 3,584 flops exist only in builds with the soft path.

The tried sets of the retry walks are kept in ``tkn_rrs_table``, 13 slots of
56 bits per context (5,824 flops in every build). A scan writes the full set
of the entry it chooses into the context's next slot, and the walk counts
its retry reads in ``tried count``. A walk makes at most 13 retry reads,
because every retry read leaves the lowest failing codeword room for valley
search (at least 3 of its 16 hard re-reads) and its first read counts too.
The valley base of a best read at a retry entry is read back from its slot
(``best slots``) by a table operation, and a tracking best read is still in
``work``, so no set is looked up again by its code.

The table unit reads one entry per cycle, of the retry table through the
registered port of ``tkn_reg`` or of the tried-set store through its own
register, and serves one operation at a time. An expansion of a retry code
or a read of a kept set reads once and gives its result 3 cycles after it
starts. A scan reads its candidate and then, for a candidate that is not a
repeat of the default or tracking set, the walk's tried sets, slot by slot,
comparing on the walk's levels. It issues the next read of the sequence every
cycle without waiting for the comparison of the one before, so a skip costs
one read that is dropped, unless that read is already the next candidate's.
With ``s`` the scan's first entry and at most ``s`` tried sets, a scan issues
at most ``(15 - s)(s + 1)`` reads, 64 at most, and gives its result within 67
cycles of its start. A commit is taken only while the unit runs no
operation, before the next operation starts, and an operation that is ready
right after a take goes ahead of the next commit. A pending commit is
therefore taken within 67 cycles plus the two of the take, which the
specification rounds to 80 cycles from the write.

Full offsets of the working steps exist twice per context. ``work`` holds the
tracking set from the tracking step until valley search replaces it with the
base, and then the soft centre. ``alt`` holds the retry entry being read, then
the valley set being built, so that probes keep the other levels at the
base.

Learned sets
~~~~~~~~~~~~

``tkn_rrs_table`` holds the 8 learned sets in flops and writes them in two
ways, each on the levels of the writing step only. The valley result is a
table operation that the context queues after its last level, before the
final read. A probe success is written by the engine itself, in the cycle of
the pass that serves the outcome, with the context's die, the step's levels
and the probe set (``work`` with the probed level at its probe offset), so
it needs no table operation while the context has a read in flight. When a
valley result and a probe success meet on one die in the same cycle, the
probe's levels are written last.

Events
~~~~~~

Each event source holds at most one event for the engine, one per context,
or one bit per context, so no queue can overflow and no event is dropped.

.. list-table::
   :header-rows: 1

   * - Event
     - Held in
     - Pushed by
     - When it is held
   * - Allocation
     - One register
     - First read of an ``auto`` job, or a soft-policy job, only when a
       context is free; that context is reserved by the register
     - Admission of such a job waits while the register is full or no
       context is free; outcomes are not taken while it is full (at most 2
       cycles)
   * - Response
     - FIFO of context number, FAIL and delivered mask, 8 deep
     - Response port, for a tag owned by a context
     - Never; a context has one read in flight, so ``s_rsp_ready`` never
       waits for the engine
   * - Decoder outcome
     - Outcome register
     - ``tkn_out``, matched to a context by job at intake
     - ``rrs_out_res_ready`` is low while it waits
   * - Lookup result
     - ``tkn_rrs_track``
     - Tracking cache response
     - The next lookup is sent only after the result is served
   * - Table result
     - ``tkn_rrs_table``
     - End of an expansion, retry scan or learned-set write
     - The next operation starts only after the result is served
   * - Soft end
     - ``tkn_rrs_softq``
     - End of a sequence in ``tkn_rrs_soft``
     - No soft sequence starts while it waits
   * - Pass
     - ``run`` bit of the entry
     - The engine, when the context can move on without an event
     - Never held

A soft start needs no pass. The context keeps its prepared centre until the
end of the sequence, and ``tkn_rrs_softq`` offers no start while a sequence
runs or an end waits, so an end is always served after its start.

A retry-table commit or ``RLT_FLUSH`` needs no pass either. ``tkn_rrs_track``
notes it in the cycle it occurs, in a pair of stale bits per context for its
read in flight, one bit per codeword for the best reads, and one flush bit for
the running soft sequence, and drops a pending update of a flushed die, or one
naming a retry entry on a commit. A context's commit bit is cleared by each
of its table results, because a commit follows a read only when it is taken
after the read's table operation, and a best read copies the bit of its read.
The flush bit of a read is cleared when the read is granted. The engine's
tracking update reads these bits. A read keeps the offsets that its table
operation gave it, so a commit never sends a queued read back to the engine.

A repeat sends the set that the context still holds from the read it repeats
(``alt`` for a retry read, ``work`` for the tracking read), and the walk's
skip rule compares later entries with that same set. A repeat clears neither
stale bit of its context, so it keeps the marks of the read it repeats, and
its tracking update is dropped when that read's would be.

Engine pipeline
~~~~~~~~~~~~~~~

In s1 the engine picks one event and registers its source and context. An
allocation goes first. Events that may complete a codeword (an outcome that
is written or erased, a soft end, a pass of a context at the end of the
ladder) take the completion register by reservation: one of them at a time,
chosen in rotating order, holds the reservation and is served as soon as the
register is empty. The other 13 requesters (five event sources and the 8
``run`` bits, less those that may complete a codeword) are served in
rotating order from the one after the last served. In s2 the engine reads
the entry through the table's read multiplexer and the event's data from its
source, applies the rule and writes the entry back at the end of the cycle.
The rule is a single instance of the ladder logic: lowest-bit searches,
level counts, masks, cap checks, valley arithmetic and step changes. The
source is freed in the same cycle. The valley result of a level takes a pass
of its own after the level's last point, so that the difference comparison
and the offset arithmetic do not meet in one cycle behind the read
multiplexer.

Two events of one context keep their order by blocking. When the event
chosen in s1 belongs to the context in s2, s1 waits one cycle and keeps its
choice. The entry is read in s2, after the write of the pass before, so no
pass reads a stale entry and nothing is forwarded. The read ports of the
other units (request fields, soft start, ingest code, table and lookup
operands, update die and row) read fields that do not change while the
context waits for that unit. While an allocation waits, the ingest code of
its context is that of the first read.

Side outputs
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Held in
     - If the consumer is not ready
   * - Recovery read request
     - FIFO of context numbers, 8 deep; ``tkn_rrs_req`` reads the fields
       from the table when it grants the head
     - Waits; a context has at most one request queued
   * - Tracking lookup
     - FIFO of context numbers, 8 deep
     - Waits; one per context
   * - Table operation
     - FIFO of context numbers, 8 deep; the operands are read from the
       table when the operation starts
     - Waits; one per context
   * - Soft step
     - FIFO of context numbers, 8 deep
     - Waits; each context joins once
   * - Completion record
     - One register, then ``tkn_rrs_cpl``
     - The reserved event waits; no other event does
   * - Tracking update
     - One pending update per context in ``tkn_rrs_track``
     - A newer update of the context replaces it, and a context is not
       reused while its update waits

A request's reads are counted when the engine queues it, because no outcome
of that context can arrive before the request is sent.

Event rate and service bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A page read is at least 9,280 stream cycles, and codeword outcomes come at
most once per 1,160 cycles over the one channel stream. A read brings one
response, at most 8 outcomes, at most two table or lookup results and at most
8 passes, so the 8 contexts bring well under 20 events per 1,160 cycles to an
engine that serves one per cycle.

An event that cannot complete a codeword has its turn within 12 turns of the
others, and a turn lasts at most 2 cycles (one blocked cycle). Reserved
events take at most one cycle in three, because the completion register is
busy for at least two cycles after each, and allocations take at most 8
cycles because at most 8 contexts are free. In a wait of ``W`` cycles,
``W <= 24 + W/3 + 8``, so ``W <= 48``. Such an event never waits for the
completion port. An event that may complete a codeword waits for at most 9
other reservations, each served within 3 cycles in which the completion
register is empty, so it is served within 38 cycles not counting those in
which the register is full. The specification states 64 cycles for both.
The bound checker of ``tkn_rrs`` asserts it for every requester, prints the
longest wait it saw, and asserts that no source or side queue is pushed while
it is full.

Ingest presents a codeword's tag to ``tkn_rrs`` from a register in the cycle
after the first beat leaves the skid buffer, and ``tkn_rrs`` registers the
result, so the lookup starts and ends at a flop in both units. Ingest takes
the result one cycle later with the first beat in its second stage and
registers it. From there it presents the job to ``tkn_reg``, whose job table
answers from its own register one cycle later, and it seeds the descrambler
with the job's row in the fourth stage. The beat pipeline is five stages
deep, so the lookups cost latency but no cycle of ``s_rd_tready``. The
registered lookup is also what tells ingest that a codeword is hard and
needs a slot, so the request for the slot starts at a flop too.

The buffer manager starts the decoder from its own record of the dispatch
(set at the start, cleared at the decoder's done pulse), which matches the
decoder's busy flag in every cycle. It does not read that flag, so no path
runs from ``tkn_bfd`` through ``tkn_cbm`` and back. The decoder's checker
asserts that every start finds the decoder idle.

The readies of ``tkn_rrs`` and ``tkn_rlt`` come from flops alone, so neither
block is crossed from an input to an output through logic. The registered
``s_rsp_ready`` is cleared while the batch queue holds 8 entries, counting a
response taken but not yet pushed, and an outstanding repeat read has a
codeword that is not yet delivered. A response offered then is taken in its
second cycle unless its own read would give a codeword up, judged with the
delivery marks up to that cycle. Such a response waits at the port until the
queue has room. The batch queue has a ninth entry, which takes a response let
in while an unsupported job is admitted in the same cycle. Ingest marks a
codeword in the cycle after its last beat, and the response comes after that
beat, so a delivered repeat is never held for more than one cycle. The repeat
queue holds 32 entries, one per job, and a job has at most one repeat
waiting, so it never holds a response. The batch queue drains through the
completion arbiter, which serves it at least every fourth record, and the
completion port waits only for the AXI port, so a held response waits for at
most 32 records and nothing on that path waits for the response port. The outcome register takes an outcome only while it is empty,
which costs one cycle between two outcomes and keeps ``reg_rrs_cpl_ready``
away from ``rrs_out_res_ready``. The tracking cache holds off every lookup and
update during a flush of fewer than 8 dies, and every update while one is
held, instead of choosing by the request's die or code.

On-chip RAM
-----------

Every array behind the RAM wrapper counts at its declared depth times width.
Under the ``TKN_SYNTH`` define the wrapper tiles each array onto IHP SG13G2
SRAM macros, whose fixed shapes hold more than the declared bits. The
mapping below is the one the wrapper builds; ``make synth`` reports the
mapping it found.

.. list-table::
   :header-rows: 1

   * - Array
     - Unit
     - Organization
     - Declared bits
     - Planned macros
     - Macro bits
   * - Hard slots
     - ``tkn_cbm``
     - 4 x 145 x 128
     - 74,240
     - 16 x 2P 256x32
     - 131,072
   * - APP memory
     - ``tkn_lsd``
     - 7 slices of 145 x 128
     - 129,920
     - 28 x 2P 256x32
     - 229,376
   * - Edge signs
     - ``tkn_cnu``
     - 551 x 128
     - 70,528
     - 4 x 2P 1024x32
     - 131,072
   * - Row data
     - ``tkn_cnu``
     - 15 x 128 x 14
     - 26,880
     - read over 8 cycles as 120 x 224, 7 x 2P 256x32
     - 57,344
   * - V2C FIFO
     - ``tkn_lsd``
     - 38 x 896
     - 34,048
     - 28 x 2P 64x32
     - 57,344
   * - Tracking cache
     - ``tkn_rlt``
     - 1,024 x 8, kept as 256 x 32
     - 8,192
     - 1 x 1P 256x32
     - 8,192
   * - Total
     -
     -
     - 343,808
     -
     - 614,400

The total of declared bits is within the specification's 336 Kibit (344,064
bits). With ``TKN_SOFT=0`` only the hard slots and the tracking cache
remain.

Layout
------

``make pnr`` lays the design out block by block with the stock OpenROAD
flow, from ``syn/config.mk`` and ``syn/tkn_top.sdc``. Every block is a whole
unit at full size, except ``tkn_cnu``, which is split into groups of check
lanes, and ``tkn_reg``, which is laid out with 4 jobs in flight instead of
32. Block size below gives the reasons and the size at which ``tkn_rrs`` is
to be laid out.

.. list-table::
   :header-rows: 1

   * - Block
     - Contents
     - Treatment
   * - ``tkn_hdp``
     - ``tkn_ing`` and ``tkn_bfd``
     - Whole, one block, so that the 1,920-bit syndrome stays inside
   * - ``tkn_cbm``, ``tkn_out``, ``tkn_enc``, ``tkn_sfb``, ``tkn_rrs``,
       ``tkn_rlt``
     - The unit of the same name
     - Whole
   * - ``tkn_reg``
     - The unit of the same name
     - Reduced to 4 jobs in flight
   * - ``tkn_cnu_lanes``
     - One group of 16 check lanes
     - Laid out first, once, and placed 8 times in ``tkn_cnu`` as an
       abstract (LEF view and a timing model at each corner)
   * - ``tkn_cnu``
     - The message memories and their control, with ``tkn_cnu_lanes`` as a
       black box
     - Split, with the 8 lane groups as abstracts, and placed in ``tkn_lsd``
       as an abstract in turn
   * - ``tkn_lsd``
     - The layered decoder with ``tkn_cnu`` as a black box
     - Whole

Laid out whole, ``tkn_cnu`` (71,361 cells after synthesis and 11 SRAM
macros) had 39,359 router violations at 80% of the first detailed-route pass
after 107 minutes on 3 cores, so it cannot finish within four hours. Its RTL
already builds the 128 lanes as 8 instances of ``tkn_cnu_lanes``, so one
group is laid out and its abstract is placed 8 times. ``make pnr`` runs
``tkn_cnu_lanes``, ``tkn_cnu`` and ``tkn_lsd`` in that order and takes an
abstract of the first two (``PNR_ABSTRACTS``).

The power grids nest. The lane group's grid ends in Metal5 stripes, which
are its power pins, and ``tkn_cnu`` crosses them with the TopMetal1 stripes
of its own grid and joins the two at every crossing. The TopMetal1 stripes
of ``tkn_cnu`` are its power pins in turn, and ``tkn_lsd`` straps them with
TopMetal2. ``syn/pdn.tcl`` finds the layer of each abstract's power pins in
its LEF view and picks the layer above.

Block size
~~~~~~~~~~

A stopped layout run cannot be resumed, so every block must
finish within four hours on 3 cores with a second run beside it. Blocks of
11,000 to 13,000 cells took 68 to 77 minutes and the denser lane group of
11,629 cells 122 minutes, while ``tkn_cnu`` laid out whole (71,361 cells)
was still in its first detailed-route pass after 107 minutes. A block is
therefore laid out near 25,000 cells and at most about 40,000. A larger
block is laid out at a reduced size, which is the same RTL with a smaller
count of jobs, recovery contexts or tags, and ``make synth`` still
synthesizes and times the full size. The counts below are those of the
layout flow's synthesis of each block alone.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells, full size
     - Layout size
     - Cells at the layout size
   * - ``tkn_reg``
     - 56,766
     - 4 jobs in flight instead of 32
     - 29,326
   * - ``tkn_rrs``
     - 165,838
     - 2 recovery contexts instead of 8, 4 jobs and 4 tags instead of 32
     - 38,737
   * - ``tkn_hdp``
     - 64,560
     - Whole
     - 64,560
   * - ``tkn_lsd``
     - 39,282 and 56 SRAM macros
     - Whole, with the ``tkn_cnu`` abstract
     - 39,282

The retry, LLR and threshold tables of ``tkn_reg`` (16,451 cells) do not
depend on the jobs in flight, so fewer than 4 jobs gain little.

The counts are local constants of ``rtl/include/tkn_defs.vh``, which every
unit includes, so a reduced layout takes them as parameters of the block's
top module, passed by name to every module that uses them.

``tkn_reg`` has the parameter ``JOBS``, the jobs in flight, which defaults
to ``TKN_JOBS`` (32) and must be a power of two from 2 to 32. ``tkn_reg``
passes it to ``tkn_reg_jt``, ``tkn_reg_cq``, ``tkn_reg_jq`` and
``tkn_reg_apb``, and each module derives the width of a job id from it. The
ports keep the 5-bit job ids of ``TKN_JOB_W``, so the reduced block has the
same pins as the full one. An outgoing id is zero-extended, and the upper
bits of an incoming id are not used. Every register keeps its layout, and
the job count in ``STATUS`` keeps its 6 bits. In the reduced block the job
count of ``BUILD`` reads 4. ``syn/config.mk`` passes ``JOBS`` 4 to the
``tkn_reg`` block while ``TKN_PNR_REDUCED`` is 1, which is the default, so
``make pnr`` lays ``tkn_reg`` out at 4 jobs. Set ``TKN_PNR_REDUCED=0`` to
lay it out at full size. ``make synth`` synthesizes ``tkn_top``, which
leaves ``JOBS`` at its default, so it still synthesizes and times the full
size.

``tkn_rrs`` has the parameters ``CONTEXTS``, ``JOBS`` and ``TAGS``, which
default to ``TKN_RCTX`` (8), ``TKN_JOBS`` (32) and ``TKN_TAGS`` (32) and
pass to every module of the sequencer that holds contexts, jobs or tags.
There must be at least 2 contexts, and the jobs are a power of two above
the contexts. The first-step entries of ``auto`` pages number ``JOBS``
less ``CONTEXTS``, as at full size. The ports keep the widths of
``TKN_JOB_W`` and ``TKN_TAG_W``. An incoming job id or tag is cut to the
block's count, and inside the block a job id keeps ``TKN_JOB_W`` bits with
its upper bits zero, so the records and the job field of a context keep
their layout. ``syn/config.mk`` passes 2 contexts, 4 jobs and 4 tags to the
``tkn_rrs`` block while ``TKN_PNR_REDUCED`` is 1. The unit test of
``tkn_rrs`` also runs at that size (``make test-unit_rrs_small``). Most of
the 38,737 cells at that size do not scale with the three counts: the
retry-table unit holds 10,482, the ladder rules 5,834 and the context table
5,091.

``tkn_hdp`` and ``tkn_lsd`` have no count to reduce, because their lanes
are the 128 bits of the code's circulant. Passing the syndrome 128 bits a
cycle would make ingest a block of its own (14,843 cells), but
``tkn_bfd`` alone would still hold 49,339 cells, so ``tkn_hdp`` stays whole.
Its first layout routed globally with +0.480 ns of setup and +0.201 ns of
hold, but its first detailed-route pass left 71,058 violations after 58
minutes, and the run was stopped in the second pass. ``tkn_lsd`` is below
40,000 cells in this count.

Port timing
~~~~~~~~~~~

Every block is timed against neighbours that sit on the same clock tree.
Its port delays are given against the clock as it arrives at one flop of
the block itself (``-reference_pin`` in ``syn/tkn_top.sdc``), the first
standard-cell flop by name that has a timing endpoint other than its own
input. The floorplan step deletes logic whose output reaches nothing after
it has read the constraints, and a reference on a deleted flop crashes the
timer; in ``tkn_hdp`` the first flop by name is the decoder's status flop,
whose output that block leaves open. Before clock-tree synthesis the clock is ideal
and that arrival is zero. After it, the arrival is the propagated insertion
delay of that flop, which differs by corner (0.612 ns at the slow corner and
0.317 ns at the fast one in ``tkn_out``). A port therefore behaves like a
neighbour's flop on the same tree at each corner, so the minimum input
delay holds against the block's propagated clock and hold repair leaves the
inputs alone. One latency figure for both corners cannot do this: with the
slow corner's figure, fast-corner hold on 78 outputs of ``tkn_out`` failed
by 0.093 ns. The layout report prints the reference flop's arrival beside
the minimum, mean and maximum of all the block's register clock pins at
both corners, and notes a reference that lies more than 0.2 ns from the
mean.

Outputs settle within 30% of the period (3.75 ns) and hold 0.3 ns after
the clock edge. Inputs are assumed to arrive only at 40% of the period
(5.0 ns) and to hold only 0.1 ns. The difference, 1.25 ns of setup and
0.2 ns of hold, is left for the route between two blocks and the skew
between their clock trees, which no block run sees. Minimum and maximum
delays are set apart on every port, and the constraints hold no timing
exception.

No path crosses a block from an input to an output through logic (see
Input-to-output paths), so these figures hold for every port but those
between ``tkn_cnu``, its lane groups and ``tkn_lsd``. The parent times
those from flop to flop through the abstracts' timing arcs, and the table
``settle_budget`` in ``syn/tkn_top.sdc`` splits the period between the
parent's wire and the abstract for the layout of each block alone.

.. list-table:: Settle times of the ports of the split check-node unit
   :header-rows: 1

   * - Ports
     - Settle (ns)
     - Budget of the path (ns)
   * - ``cnu_rd_msg_s2``, ``cnu_wr_msg_s2``, ``cnu_wr_edge_sign_s2``
     - 4.75
     - 4.75 from the lane group's flops, through a lane arc of about 3 ns
   * - ``cnu_lsd_rd_msg_s2``, ``cnu_lsd_wr_msg_s2``
     - 6.25
     - 1.50 from the lane group's pins across ``tkn_cnu``
   * - ``lsd_cnu_wr_sign_s1``
     - 7.25
     - 7.25 from the edge of the V2C FIFO's clock, whose SRAM data comes
       about 5.3 ns after it
   * - ``cnu_rd_sign_s1``
     - 7.75
     - 7.75 from the edge of the edge-sign memory's clock, in the same way
   * - ``cnu_rd_pos_s1``, ``cnu_wr_pos_s1``, ``cnu_wr_set_s1``
     - 8.25
     - 4.50 of broadcast across ``tkn_cnu`` to every lane group
   * - ``cnu_wr_sign_s1``
     - 9.75
     - 2.50 across ``tkn_cnu`` from ``lsd_cnu_wr_sign_s1``

A lane group registers every input of its s2 message logic in its own flops
(see Input-to-output paths), so a tag broadcast across ``tkn_cnu`` or a late
sign ends at a flop with most of the period behind it, and ``tkn_lsd`` has
6.25 ns from the message pins of ``tkn_cnu`` to its s3 flops.

Registered ports between blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every output of a layout block comes from a flop of that block or from a
macro's registered output. The ports that a request and its answer share
across two blocks therefore take one cycle each way. The table gives the
timing that both sides of each such port are built to. Cycle t is the cycle
in which the requesting side drives the port from its own flop.

.. list-table::
   :header-rows: 1

   * - Port
     - From, to
     - Timing
   * - ``rrs_jt_id``, ``ing_jt_id`` and the job-table fields ``jt_rrs_die``,
       ``jt_rrs_row``, ``jt_rrs_ptype``, ``jt_rrs_mask``, ``jt_rrs_policy``,
       ``jt_ing_row``
     - ``tkn_rrs`` and ``tkn_hdp`` to ``tkn_reg`` and back
     - The fields of the id of cycle t are in a register of ``tkn_reg`` in
       cycle t+1.
   * - ``ing_rrs_soft_busy``
     - ``tkn_hdp`` to ``tkn_rrs``
     - High in cycle t+1 when ingest held in cycle t a beat in its skid
       buffer that opens a codeword, a first beat whose tag lookup has not
       answered, a beat of a forwarded soft codeword, or the start or end
       pulse of one. The soft sequence frees or converts the working set only
       after it has been low for 4 cycles.
   * - ``reg_out_cnt_idx``, ``out_reg_cnt_data``
     - ``tkn_reg`` to ``tkn_out`` and back
     - The counter selected by the index of cycle t is in a register of
       ``tkn_out`` in cycle t+1.
   * - ``reg_sfb_bin_idx``, ``sfb_reg_bin_data``
     - ``tkn_reg`` to ``tkn_sfb`` and back
     - The bin counter selected in cycle t is in a register of ``tkn_sfb`` in
       cycle t+1.
   * - ``reg_rrs_learned_idx`` (4 bits, die and word), ``rrs_reg_learned_data``
       (32 bits)
     - ``tkn_reg`` to ``tkn_rrs`` and back
     - The word of the learned set (``LEARNED_LO`` or ``LEARNED_HI`` of the
       die) selected in cycle t is in a register of ``tkn_rrs`` in cycle t+1.
   * - ``rrs_retry_rd_en``, ``rrs_retry_rd_idx``, ``reg_retry_rd_data``
       (56 bits)
     - ``tkn_rrs`` to ``tkn_reg`` and back
     - One entry of the active retry table per cycle. The entry read in
       cycle t is in a register of ``tkn_reg`` in cycle t+1.
   * - ``reg_retry_commit_pending``, ``rrs_retry_commit_take``,
       ``reg_retry_commit``
     - ``tkn_reg`` to ``tkn_rrs`` and back, ``reg_retry_commit`` also to
       ``tkn_rlt``
     - A written retry commit is held pending. ``tkn_rrs`` takes it with a
       one-cycle pulse between two operations of its table unit. In the
       cycle after the take, the active table holds the new entries,
       ``reg_retry_commit`` pulses and pending is low again.
   * - ``sfb_llr_rd_en``, ``sfb_llr_rd_idx``, ``reg_llr_rd_data`` (32 bits)
     - ``tkn_sfb`` to ``tkn_reg`` and back
     - The active LLR table selected in cycle t is in a register of
       ``tkn_reg`` in cycle t+1. An LLR commit whose write lands in cycle t-1
       or earlier is in that table.
   * - ``reg_bf_thr_wr_en``, ``reg_bf_thr_wr_idx``, ``reg_bf_thr_wr_data``
       (15 bits)
     - ``tkn_reg`` to ``tkn_hdp``
     - Each APB write of a threshold entry is passed on from a register of
       ``tkn_reg`` one cycle after its access phase, and ``tkn_bfd`` keeps
       its own copy of the table, reset to the same values.
   * - ``ing_cbm_wr_en``, ``ing_cbm_wr_col``, ``ing_cbm_wr_data``,
       ``ing_cbm_done_*``
     - ``tkn_hdp`` to ``tkn_cbm``
     - ``tkn_cbm`` registers each column write and the done before its slot
       RAMs, so a column sent in cycle t is written at the end of cycle t+1
       and the slot passes to the decoder or the output queue one cycle
       after the done.
   * - AXI client channels of ``tkn_out`` and ``tkn_sfb``
     - both ways
     - Valid and ready follow AXI. The readies of ``tkn_reg`` come from
       flops, through a two-entry skid buffer per client and channel, and a
       client that is ready keeps one beat per cycle.

The retry, LLR and threshold tables, the learned sets and the counters no
longer cross a block boundary as flat buses.

Floorplan
~~~~~~~~~

A block's pins are placed by the flow along the edges of its die, on Metal2
at the top and bottom and Metal3 at the left and right, at least 3 tracks
apart, so that a wide bus is spread along the edge instead of packed at the
minimum pitch beside the cells it drives. A die sized by utilization alone
holds the pins of most blocks at well under one pin per 2 um of perimeter.
The table gives each block's port bits, the die edge that its default
floorplan gives from the synthesized cell area, and the pins per um of
perimeter that result.

.. list-table::
   :header-rows: 1

   * - Block
     - Port bits
     - Cells (mm2)
     - Macros (mm2)
     - Die edge (um)
     - Pins per um
   * - ``tkn_hdp``
     - 919
     - 0.844
     -
     - 1,712 (30%)
     - 0.13
   * - ``tkn_cbm``
     - 1,020
     - 0.099
     - 1.540
     - 3,200 x 1,340, pins on 1,120 um
     - 0.91
   * - ``tkn_out``
     - 635
     - 0.164
     -
     - 675 (40%)
     - 0.24
   * - ``tkn_enc``
     - 144
     - 0.352
     -
     - 973 (40%)
     - 0.04
   * - ``tkn_sfb``
     - 2,325
     - 0.379
     -
     - 1,008 (40%), set to 1,280
     - 0.58, then 0.45
   * - ``tkn_rrs``
     - 817
     - 1.068
     -
     - 1,669 (40%)
     - 0.12
   * - ``tkn_rlt``
     - 122
     - 0.017
     - 0.049
     - 777 (12%)
     - 0.04
   * - ``tkn_reg``
     - 1,583
     - 0.883, and 0.566 at 4 jobs
     -
     - 1,521 (40%), and 1,225 (40%) at 4 jobs
     - 0.26, and 0.32 at 4 jobs
   * - ``tkn_cnu_lanes``
     - 781
     - 0.131
     -
     - 607 (40%), pins on the left and right edges
     - 0.64
   * - ``tkn_cnu``
     - 2,235
     - 0.037
     - 1.731, and 2.951 in 8 lane groups
     - 3,200 x 3,800, set by the macro plan, pins on the left and right edges
     - 0.34
   * - ``tkn_lsd``
     - 1,960
     - 0.821
     - 4.169
     - 5,600 x 5,280, set by the macro plan, pins on the top edge
     - 0.10

The die of ``tkn_sfb`` is sized from the pin count at 2 um a pin instead.
``tkn_reg`` is laid out at 4 jobs on the default 40% core, whose edge holds
its pins at 3 tracks apart, and its cell area at that size is that of the
layout flow's synthesis of the block. The 16 slot macros of ``tkn_cbm``
are placed by hand in four rows, and its pins can only sit on the left and
right edges beside the two channels between the rows, so they take Metal5
as well as Metal3 there.
The corridor between the two middle rows is 60 um wide, because wires cross
it on Metal5 from one channel to the other, and at 20 um it overflowed the
global router by one track.
``tkn_out`` is placed at a target density of 0.50 instead of 0.60. Its CRC
takes a 128-bit column from the input pins in one cycle, and at the higher
density the XOR tree gathers beside those pins. Cell areas are those of
``make synth``, and a die edge includes the margin of 17.5 um around the
core.

The lane group has its pins to the layered decoder on the left edge and
those to the memories and control of ``tkn_cnu`` on the right edge. The 485
pins of the right edge take Metal5 as well as Metal3 and need 350 um of edge
at 3 tracks, so the die is sized by utilization. ``tkn_cnu`` places the
groups in two columns of four along its left and right edges, beside its own
pins to the layered decoder, which are held to those two edges. The right
column is mirrored, so that every group's memory side faces the middle
(``syn/cnu_macros.tcl``). The eleven memory macros stand in one column
between two side channels of 586 um, in pairs whose pins face each
other across 150 um: the edge-sign macros of the lower four groups at the
bottom, those of the upper four at the top, and the seven row-data macros in
the middle, with the 8:1 row-data multiplexer in the side channels beside
them. The die is the size of that plan. On a plan of 2,600 x 3,300 um,
with channels half as wide, global placement diverged. ``tkn_cnu`` is
placed without the placer's routability loop, because many of its nets join
the fixed groups and memories, some of them all eight groups, and inflating
its 6,000 placed cells relieves none of that congestion. The global router
found room on the wider plan. The cell areas of the lane group and
of ``tkn_cnu`` without its groups are those of the layout flow's synthesis,
and the macro area of ``tkn_cnu`` counts the die of each group.

``tkn_lsd`` places ``tkn_cnu`` at the bottom centre of its die
(``syn/lsd_macros.tcl``), so that lanes 0 to 63 face a 457 um channel on the
left and lanes 64 to 127 one on the right. The 28 V2C macros stand in a
column of 14 at each edge of the die, level with the lanes they hold,
because their read data must reach the write-sign pins of ``tkn_cnu`` by
7.25 ns. The 28 APP macros form a band of 4 rows by 7 across the top, one
column a slice, in back-to-back pairs whose pins face 250 um channels, and
all 1,960 pins sit on the top edge. The parent of an abstract merges the
child's final GDS into its own.

Hold after detailed routing came out up to 0.25 ns below the figure after
global routing on the large dies: ``tkn_cnu`` had +0.115 ns after global
routing and -0.130 ns at the end, on a hold buffer into an edge-sign macro,
and ``tkn_rrs`` at full size ended at -0.062 ns. The hold repair of
``tkn_cnu``, ``tkn_lsd`` and ``tkn_rrs`` therefore aims at 0.4 ns instead of
the flow's 0.2 ns, and ``tkn_cnu`` then ended at +0.177 ns.

The first placement of ``tkn_cnu``, on a die of 4,040 x 2,100 um with the
groups in two rows along the bottom and top edges and the memories between
them, overflowed the global router on 49.8% of its tiles. The macros cover
58% of that core and block the layers below TopMetal1, and 3.9 m of the
5.7 m of wire ran along the die's width between groups at its ends and
memories in its middle, so the column plan keeps every group one side
channel away from its memories on a die that is nearer square.

Input-to-output paths
~~~~~~~~~~~~~~~~~~~~~

Paths from one block to another start and end at flops of the two blocks,
so that each block can be timed alone against its port delays and two
blocks that each pass their own constraints also meet timing between them.
``make elab-blocks`` follows every input of every layout block to the
outputs it reaches in the RTL (with ``tkn_cnu_lanes`` as a black box of
``tkn_cnu``, and ``tkn_cnu`` as one of ``tkn_lsd``) and fails on any path
through logic. A plain wire through a block, with no cell on it, is listed
and allowed. Yosys maps the bitwise logic to single-bit gates and follows
each input bit forward to the outputs, stopping at flops, latches and RAM
write ports. Adders, shifters and wide multiplexers are followed as whole
cells, so the list can hold a path that a gate netlist lacks but never
misses one. The ports of the table in Registered ports between blocks are
the usual remedies: a request and its answer take one cycle each way, a
ready comes from a flop through a two-entry skid buffer, and a read of
another block's register takes APB wait states.

``tkn_cnu`` and its lane groups have no such path. The old and new check
messages are built in s2 from the position and set of the edge and from its
sign, and each lane group takes these one stage early and registers them in
its own flops. ``tkn_lsd_ctrl`` gives ``tkn_cnu`` its s1 tags
(``lsd_rd_pos_s1``, ``lsd_wr_pos_s1``, ``lsd_wr_set_s1``), the read signs
come from the edge-sign memory and the write signs from the V2C FIFO's read
data. The tag flops in the groups copy those of ``tkn_lsd_ctrl`` with the
same reset, the write-sign flops copy part of the V2C word register of
``tkn_lsd``, and the read-sign flops replace those of ``tkn_cnu``. Every
stage from s1 to s2 moves on each clock without an enable (a stop clears
only the valid bits), so every copy holds the same value as its original in
every cycle and the ports of ``tkn_lsd`` see no change. Each group also takes the set
of a finished layer for the row-data write-back from the same event as the
write-back counter of ``tkn_cnu``, so its row-data output starts at a flop
of its own too.
