Takin-ECC microarchitecture
===========================

Takin-ECC runs on one 80 MHz clock with one active-low asynchronous reset,
released through ``tkn_rst_sync``. Eleven units share the work. This release
contains the read path from descriptor to completion: ``tkn_reg``,
``tkn_rrs``, ``tkn_ing``, ``tkn_cbm``, ``tkn_bfd`` and ``tkn_out``. The soft
path (``tkn_sfb``, ``tkn_lsd``, ``tkn_cnu``), the tracking cache
(``tkn_rlt``), the recovery ladder inside ``tkn_rrs`` and the write path
(``tkn_enc``) are described here as planned and are not yet in the RTL. The
README's known-issues list says what is missing.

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
       counters (planned)
   * - ``tkn_lsd``
     - Layered schedule, APP memory, V2C FIFO, two 128-lane shifters, hazard
       scoreboard, early stop (planned)
   * - ``tkn_cnu``
     - 128 check-node lanes, compressed message memories (planned)
   * - ``tkn_rlt``
     - Read-level tracking cache of 1,024 entries (planned)
   * - ``tkn_enc``
     - CRC insertion, dual-diagonal encoding, scrambling (planned)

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
     - Combinational reads of the job table, valid while the job is in flight
   * - Completion requests
     - ``rrs_reg_cpl_*``
     - Exactly one per codeword of every admitted job
   * - Output AXI clients
     - ``out_reg_ar_*``, ``out_reg_aw_*``, ``out_reg_w_*``
     - Bursts of at most 16 beats that never cross 4 KB; responses in order
       per client
   * - Tag lookup and delivery
     - ``ing_rrs_tag``, ``rrs_ing_tag_*``, ``ing_rrs_dlv_*``
     - A tag is valid from its request until its response; delivery marks a
       codeword that passed every stream check
   * - Slots
     - ``cbm_ing_avail``, ``ing_cbm_*``
     - Ingest takes one free slot and keeps it through discarded codewords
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

Buffers and ownership
---------------------

Each hard slot is a 145 x 128-bit one-read one-write RAM and has exactly one
owner: free, ingest, waiting, decoder received word, decoder decision word,
output queue or output. Ingest takes a free slot at a codeword's first beat
and drops ``s_rd_tready`` only when none is free. At the last beat the slot
goes to the output queue (erased or clean) or waits for the decoder.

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
decoder, so the two are never given the same slot. ``s_rd_tready`` drops at a codeword's first beat only
when no slot is free or the only free slot is held for a waiting codeword's
decision word. When a decision slot and an ingest slot join the output queue
in the same cycle, the decision slot goes first. The recovery sequencer
accepts every outcome from the output unit without waiting for a recovery
context; only the completion path to ``tkn_reg``, which waits for the AXI
port, can hold it. It processes a read's response one cycle after accepting
it, so a delivery mark that ingest makes in the cycle after the read's last
beat is still seen.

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

Soft information builder (planned)
----------------------------------

``tkn_sfb`` builds the bins in the APP memory by read-modify-write, one
column block every 8 beats. A read's disagreements first go to a staging bit
of each word and are folded into the level on the next pass, and only if the
read passed the stream checks. A malformed read can still overwrite the
staging bits of the columns it reached before it failed, so ``tkn_sfb``
records the highest column that malformed reads have overwritten since the
last good read. The next pass, or the conversion, discards the staging bits up
to that column and folds the rest with the good read's pair index, so the
good read keeps its disagreements in the columns the bad read never reached.

Layered soft decoder (planned)
------------------------------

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
Pipeline registers split the variable and check loop. The check lanes,
the sign-magnitude message storage with two's-complement conversion and
clipped sums in the variable units, and the split feedback loop follow the
partially parallel decoder of "A 480Mb/s LDPC-COFDM-Based UWB Baseband
Transceiver" (ISSCC 2005, paper 24.2, the LDPC decoder of Figure 24.2.2).
The 0.75 scaling and the Z-lane update over circulants with one edge per
check-variable pair follow "OFDM and SOQPSK Transceiver Hardware
Implementation with Preliminary Results" (International Telemetering
Conference, section 5, LDPC Decoder).

Recovery ladder (planned)
-------------------------

``tkn_rrs`` will keep 8 recovery contexts, one per page, each with its
failing codewords, per-codeword read counts, the best syndrome weight and its
offset set, and its own copy of the seven working offsets. The ladder is the
tracking read, the retry walk, valley search by one level at a time and the
soft sequence, as the specification describes.

On-chip RAM
-----------

Every array behind the RAM wrapper counts at its declared depth times width.
Under the ``TKN_SYNTH`` define the wrapper tiles each array onto IHP SG13G2
SRAM macros, whose fixed shapes hold more than the declared bits. The
mapping below is the planned one; ``make synth`` reports the mapping it
found.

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
     - 145 x 896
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
     - 1,024 x 8
     - 8,192
     - 1 x 1P 1024x8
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
