Design review
=============

The architecture was reviewed before any design work, by working concrete
cases through it: operations that meet on the same state, full queues, and
errors and resets in mid-operation. The budgets were recomputed. Every fault
below was shown with a failing case, and the architecture was changed to fix
it.
Rows 1 to 18 come from the review of the first plan, rows 19 to 23
from the review of the fixed plan, row 24 from the model of the
bit-flipping rule, rows 25 to 38 from the review of the interfaces of
the soft path, the recovery ladder, the tracking cache and the write path,
rows 39 to 46 from the review of the recovery sequencer rebuilt as one
engine over a context table, rows 47 to 53 from the review of the
registered tag lookup, retry-table commits during the walk, the readies of
the sequencer and the tracking cache taken from flops, and the port timing
of the block layout, rows 54 and 55 from the first layouts with those
port constraints, rows 56 and 57 from the sequencer's learned sets
after a probe success and its hold of a ``hard`` job's response, row 58
from the top-level tests of retry-table commits around a FAIL repeat,
row 59 from the synthesis of the final tree, row 60 from the placement
of ``tkn_cnu`` split into lane groups, row 61 from the top-level tests
that mix retry-table commits with every recovery step, row 62 from the
top-level tests of the response port, rows 63 to 67 from the review of the
registered block boundaries and narrow table ports, row 68 from the
timing of ``tkn_reg``, row 69 from the top-level tests of the
registered boundaries, row 70 from the mixed recovery tests with
``RR_SPLIT`` writes, row 71 from the layout of ``tkn_cbm``, and rows 72
to 78 from top-level tests at the ports and the review of their fixes.
Each row names the test or run that
covers it. A test that does not exist yet is marked as not yet written, and
a row whose fix is partial says what remains.

A serious fault breaks a requirement of the specification. A minor one
costs time or correction power within it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The decoder copies the ingest syndrome and starts at once while its
       decision slot still holds an older codeword. If the syndrome reaches
       zero at column 40 of iteration 1, columns 41 to 144 keep the old data
       and the CRC fails.
     - serious
     - In the copy case the first iteration takes the received word as the
       decision and writes all 145 columns. The slot passes to ``tkn_out``
       only after the last decision write.
     - ``top_iter1_clear``, ``unit_bfd`` (syndrome reaching zero early in
       iteration 1, copy and recompute starts)
   * - 2
     - With slow AXI writes the decoder finishes, ingest takes the freed
       received slot, and later codewords take every slot that output
       frees, until all four slots wait for a decision slot. ``s_rd_tready``
       then stays low for good.
     - serious
     - A freed slot goes to a waiting codeword's decision word before it goes
       to ingest. The decoder copies the ingest syndrome only when no older
       codeword waits.
     - ``top_axi_backpressure``, ``make model`` (``slots_no_priority``,
       ``cbm_cycle_no_hold``), ``a_priority`` and ``a_dispatch`` proved by
       ``make formal-cbm`` and checked by the ``tkn_cbm`` checker in every
       test
   * - 3
     - Valley search shifts all read levels together. On a page with two
       levels the ones count rises at one level and falls at the other, so
       the differences cancel and the chosen valley is noise.
     - serious
     - Valley search probes one read level at a time with the others at the
       base, and keeps its results per die in a learned offset set.
     - Valley landing near the lowest error rate on every page type in
       ``test-rec_selftest``, ``top_recovery_valley`` on every page type
   * - 4
     - In-place bin conversion and the bin spill share the APP memory read
       port. The spill falls behind after about 24 words, so later words
       would be spilled as LLRs.
     - serious
     - Conversion reads a word, queues its bins for the spill and only then
       writes the LLRs. It stalls on a full spill queue, so it takes at least
       the 870 beats of the spill.
     - ``top_soft_spill_backpressure``, comparing every spill beat, the
       corrected-bit count and the bin counters with the model
   * - 5
     - A soft codeword's record is written before ``tkn_sfb`` reads the bins
       back, so the corrected-bit count is missing, and an AXI error would
       lose it for good.
     - serious
     - The record is written only after the read-back. A failed read-back is
       repeated once before the record goes out with the statistics-missing
       flag.
     - ``top_soft3_stats``; ``top_soft_spill_backpressure`` with an AXI
       error on a spill write, on one read-back and on a read-back and its
       repeat
   * - 6
     - A stream error is treated as a failed read and the whole mask is read
       again, so codewords already written complete twice. A missing TLAST
       shifts the indices of later codewords, and tags cannot be reused
       safely.
     - serious
     - TUSER carries the codeword index, and the response follows the read's
       last beat. A bad codeword is discarded alone, only the codewords not
       delivered intact are read again with a new tag, and a tag is free at
       its response.
     - ``top_stream_errors`` with a scoreboard that fails on a second
       completion, ``a_rrs_record`` in the ``tkn_reg`` checker,
       ``a_cpl_once`` in the ``tkn_rrs`` checker and ``a_accept_reserved``
       in the ``tkn_reg_cq`` checker, ``make formal-reg_cq``, ``make model``
       (``slots_stream_faults``)
   * - 7
     - The block is reset alone in mid-traffic. An accepted AXI burst is
       completed by the next burst's data, a half-sent codeword on the write
       stream is finished by the next job, and a stale response matches a
       reused tag.
     - serious
     - The AXI port and the channel controller's ports must be reset
       together with the block. A drain bit finishes every started transfer
       and reports idle.
     - ``top_reset_traffic``, ``top_reset_ports`` (a reset with a
       transfer of each port in flight), ``top_reset_first_cycle``
       (transfers offered in the first cycle after reset), both reset tests
       also on the ``TKN_SOFT=0`` and ``TKN_RLT=0`` builds
       (``top_soft0_reset_*``, ``top_rlt0_reset_*``), ``top_drain``
   * - 8
     - Policy ``soft3`` uses the whole soft cap of 7 reads, so a FAIL on
       read 4 that is retried makes 8 reads. A retried FAIL on the 16th hard
       re-read makes 17.
     - serious
     - The cap is checked before every read, retries included. A FAIL on an
       offset read ends the soft reads and the decoder runs on what was
       merged. A FAIL on the centre read, or no cap left, ends the codeword
       as uncorrectable with the read-failure flag.
     - ``top_read_fail_cap`` for hard reads, ``top_soft_read_fail`` with a
       FAIL at every soft read position, ``top_recovery_read_fail``,
       ``top_recovery_caps`` and the read caps of the recovery-policy model
       on every request, ``a_cpl_legal`` in the ``tkn_rrs`` checker
   * - 9
     - A tracking read and a walk of all 16 retry entries use up the 16 hard
       re-reads, so valley search never runs and the soft centre has no
       valley result.
     - serious
     - ``RR_SPLIT`` divides the 16 re-reads between the tracking read, the
       retry walk, the probes and the final valley read, with defaults that
       leave room for valley search. Without a valley result the soft centre
       is the tried set with the lowest syndrome weight.
     - ``top_recovery_stale_track``, a stale tracking entry with every
       retry entry failing
   * - 10
     - Early stop needs the old APP sign in the write phase, and no budgeted
       array holds it.
     - serious
     - The V2C FIFO word carries the old APP sign, 7 bits per lane. Tracking
       entries shrink to 8 bits to keep the RAM total.
     - ``make synth`` RAM table, soft iteration counts
       compared with the model on every soft decode of the ``top_soft*`` and
       ``top_recovery*`` tests
   * - 11
     - RAM is counted at its declared size, but the IHP macros hold far more
       than the declared bits.
     - serious
     - The budget stays in declared bits, because macro capacity depends on
       the fixed macro shapes. The README lists the macros of each array and
       their capacity beside it.
     - ``make synth``, which reports the declared bits and the macro
       capacity of every array, itemized in the README
   * - 12
     - The standard-cell area of the ``TKN_SOFT=0`` build is estimated near
       50% of the default build, because the hard path keeps three
       1,920-bit registers, ten rotators, the job table and the shadowed
       tables in flops.
     - serious
     - The hard path is kept lean. The job table holds no buffer addresses,
       which ``tkn_out`` re-reads from the descriptor. The design is
       synthesized early so that the ratio is known before the soft path is
       built.
     - ``make synth`` and ``make synth-soft0``, which print the area share
       of both builds; the share misses its target (the README's known
       issues give the figure)
   * - 13
     - Stopping after one iteration without a sign change reports failure for
       a word that becomes a codeword during iteration 20, and costs an extra
       iteration on every success.
     - minor
     - Each layer has a flag that a satisfied check sets and a sign change of
       any of its variables clears. Decoding stops when every flag is set,
       and a read-only check pass follows iteration 20.
     - ``top_soft_last_iteration``, iteration counts compared with the
       model
   * - 14
     - A retry-table commit changes what cached offset codes mean, and a
       commit in the middle of a walk moves the valley base.
     - minor
     - A commit affects only reads issued after it. A sweep invalidates the
       tracking entries that name a retry entry.
     - ``top_recovery_commit``, a commit during a retry walk and during a
       soft sequence
   * - 15
     - A malformed soft read has already lowered bin levels by
       read-modify-write, which cannot be undone.
     - minor
     - A read's disagreement goes to a staging bit and is folded into the
       level only after the codeword passes the stream checks.
     - ``top_soft_stream_error``
   * - 16
     - The V2C FIFO would need the layer degree plus the finalize latency,
       more than its 38 entries.
     - minor
     - The next layer's read phase stalls while the FIFO is full.
     - Soft iteration of at most 700 cycles, measured over the soft tests
       by ``make soft-latency``
   * - 17
     - The next iteration's threshold needs the syndrome weight, whose count
       cannot fit in the single-cycle loop, so iterations would need a
       bubble.
     - minor
     - There is no bubble. The weight is counted in a pipeline beside the
       loop, and the specification says which weight selects the next
       threshold. The recompute case of 9 passes stays within the lag bound.
     - ``unit_bfd`` iteration counts compared with the model
   * - 18
     - The lag that a slow codeword can cost before ``s_rd_tready`` drops was
       given as one codeword. It is 1,160 cycles minus the drain time.
     - minor
     - The bound is about 750 cycles.
     - ``top_slow_codewords``, ``top_throughput``
   * - 19
     - After a block reset, or a short or long host sector, the host write
       stream is out of step, and shifted sectors are programmed with a valid
       CRC.
     - serious
     - The host write stream is reset with the block. A sector whose TLAST
       comes on the wrong beat ends at that TLAST, and a short sector is
       padded. Its codeword is programmed with the metadata CRC inverted and
       completes uncorrectable with the invalid flag, so misframed data is
       never programmed as good.
     - ``top_enc_framing``, ``top_write_reset``, ``top_reset_first_cycle``
       (a host beat offered in the first cycle after reset)
   * - 20
     - Two recoveries on one die overwrite each other's read levels in
       mid-sequence, through the shared learned set or a retry-table commit
       during a soft sequence.
     - serious
     - Every recovery context copies the seven working offsets when a valley
       search or soft sequence starts, and uses only its copy for its reads
       and its completion record.
     - ``top_recovery_two_pages``, ``top_recovery_commit``
   * - 21
     - The hard path has no way down from its estimated 50% of the area to
       the required 40%.
     - serious
     - Each syndrome row stays in the alignment of the last column that
       touched it and is rotated by shift differences. This removes the four
       return rotators of the decoder loop and lets ingest use the same
       convention. Rarely used job fields stay in memory, and buffer
       addresses are re-read from the descriptor. Gate budgets for the hard
       and soft halves are set and measured.
     - ``make synth-soft0``, which prints the share; the share misses its
       target (the README's known issues give the figure)
   * - 22
     - An error response on the descriptor re-read by ``tkn_out`` leaves an
       accepted codeword without a completion, and ``CQ_TAIL`` stops.
     - serious
     - On a re-read error no data is written, the slot is freed and the
       codeword completes with its status and the bus-error flag. The job
       ring halts only on an error in the admission fetch.
     - ``top_axi_errors``, ``make formal-reg_cq`` and the ``tkn_reg_cq``
       checker (``CQ_TAIL`` publishes every reserved entry once, in job
       order, as soon as its record is written)
   * - 23
     - A truncated soft read throws away part of the staging bits of the
       previous good read.
     - minor
     - ``tkn_sfb`` records the highest column that a malformed read has
       overwritten since the last good read. The next pass or the conversion
       discards the staging bits up to that column and folds in the rest
       with the good read's index.
     - ``top_soft_stream_error``, a read cut short after a good one
   * - 24
     - With one energy threshold for every column, a single error in a
       weight-2 parity column makes its neighbour flip first, and the error
       walks one column down the staircase per iteration. Only 87% of
       codewords at RBER 1e-3 finish within 8 iterations, against the
       99.5% that the throughput target needs.
     - serious
     - Parity bits flip only when all their checks are unsatisfied, or to
       undo a flip. A sweep flag in the threshold table lets a staircase bit
       follow its lower row's check when an iteration starts with very few
       unsatisfied checks, which clears runs of parity errors in one pass.
       Information bits keep the threshold rule.
     - ``make bf-rate`` (99.80% of 2,000 codewords), ``unit_bfd`` against
       the model, ``top_throughput``
   * - 25
     - A valley-search probe asks for the pilot again after the pilot
       succeeded on an earlier probe, so a published codeword is written a
       second time and gets a second outcome.
     - serious
     - The pilot is fixed when valley search starts. If it succeeds, the
       search ends at once with no further probe or final read, the learned
       set is not changed, and the codewords still failing go on to the soft
       step.
     - ``top_recovery_pilot_success``, on a lower and an upper page
   * - 26
     - The base of valley search is taken from the page's best read, which
       can belong to another codeword, and the ones count of the base read
       is not kept.
     - serious
     - Every failing codeword keeps its lowest syndrome weight with that
       read's offset set and raw ones count. The pilot's best read is the
       base and gives the base point.
     - ``top_recovery_valley_base``, with the page's best read on another
       codeword and probe counts that pick another interval from any other
       base count
   * - 27
     - With a valid tracking entry and eight retries, a middle page needs
       all 16 hard re-reads, so a first-step repeat pushes the final valley
       read past the cap, and with four probes no page type has room.
     - serious
     - The retry walk stops early when another retry read would leave the
       pilot candidate fewer re-reads than valley search needs. Valley search
       runs only when the pilot has room for all of its reads.
     - ``top_recovery_caps`` (a valid tracking entry with a first-step
       repeat on a middle and a lower page, and four probes)
   * - 28
     - Both probes of a level fail, the tie picks the first interval, and
       the level moves without any measurement. A large ``STEP`` leaves the
       8-bit offset range.
     - minor
     - A level whose intervals all carry the largest difference keeps its
       base offset. Probes are never repeated. Probe offsets and valley
       results saturate.
     - ``top_recovery_valley_fail`` (both probes of a level with FAIL, a
       pilot cut short on one probe and FAIL on the other, a ``STEP`` of
       200 that saturates, an odd ``STEP``)
   * - 29
     - The soft decoder stops when the last flag is set by a read phase that
       overlaps the previous layer's write phase, before a late write clears
       another layer's flag.
     - serious
     - A layer's flag result is applied only after the previous layer's
       last APP write, and all 15 flags are tested only then.
     - ``unit_lsd`` (iteration count, stop layer and every APP value against the model, also with the edge order reversed)
   * - 30
     - With a short ``RLT_AGE`` period the sweeps run back to back, and a
       waiting tracking update that each next sweep covers waits forever,
       which stalls the sequencer's outcomes.
     - serious
     - A waiting update is written right after the sweep it waited for, so
       it waits for one sweep at most. No outcome of the sequencer waits for
       the cache.
     - ``unit_rlt`` (``back_to_back``), ``a_held_one_sweep`` and
       ``a_release_after_sweep`` in the tracking cache checker,
       ``make formal-rlt``
   * - 31
     - A retry read at entry 3 is sent, firmware commits a new table, and
       the read's later success stores code 3, which now names offsets that
       were never read.
     - minor
     - A success updates no tracking entry when its read was sent before a
       commit and its code names a retry entry, or before a flush of its
       die.
     - ``top_recovery_commit`` (a commit and an ``RLT_FLUSH`` while the
       winning retry read is in flight)
   * - 32
     - Two pages of one die in valley search write their whole valley sets
       into the learned set, so the second overwrites levels that only the
       first measured.
     - minor
     - Only the page type's levels are written to the learned set.
     - ``top_recovery_two_pages`` with a lower and an upper page
   * - 33
     - ``SOFT_DELTA``, ``PAGE_LEVELS``, ``RR_SPLIT`` or ``SCRATCH`` written
       in the middle of a soft sequence or a recovery step gives lopsided
       pairs, mixed probe steps or a read-back of another area.
     - minor
     - The sequence, the step and the conversion latch the values they use
       when they start.
     - ``unit_sfb`` (table changed after the conversion handshake),
       ``top_recovery_settings`` (``RR_SPLIT`` and ``PAGE_LEVELS`` during
       the retry walk and valley search, ``SOFT_DELTA`` during a soft
       sequence), ``top_soft_settings`` (``SOFT_DELTA`` and ``PAGE_LEVELS``
       during a soft sequence, ``SCRATCH`` during a spill),
       ``top_step_settings`` (``RR_SPLIT`` and ``PAGE_LEVELS`` during valley
       search), ``test-rec_selftest`` (settings latched per step)
   * - 34
     - A soft decode fails its CRC while its last spill writes are still
       open, the next conversion writes the same scratch beats, and a late
       error is charged to the wrong decode.
     - minor
     - A conversion starts only after every spill write of the previous one
       has been answered.
     - ``unit_sfb`` (conversion waits for slow spill responses)
   * - 35
     - The tracking cache as one entry per word cannot sweep 1,024 entries
       in the stated sweep times.
     - minor
     - The cache is kept as 256 words of four entries (one 256x32 macro).
     - ``unit_rlt`` (sweep lengths), ``make synth`` mapping
   * - 36
     - The program response arrives one cycle after the last beat of a page
       whose sector 7 was misframed, before the encoder reports it, and
       codeword 7 completes ``CLEAN``.
     - serious
     - A write job completes only when both the program response and the
       encoder's end of page have arrived.
     - ``top_enc_framing`` with the response in the cycle after the last
       beat and sector 7 short, long or followed by a FAIL
   * - 37
     - The interface tables of the sequencer and of its soft sequence name
       different signals, so a recovered codeword loses its bus-error flag.
     - serious
     - The architecture's tables list every port of the soft sequence.
     - ``make lint`` (no unconnected port), ``top_soft3_stats`` with errors
       on the data and metadata writes of codewords recovered by a soft
       policy and by the ladder's soft step
   * - 38
     - A soft policy job is centred on a valid tracking entry although
       ``RR_SPLIT.TRACK_EN`` is clear.
     - minor
     - Soft policies use the tracking entry only with ``TKN_RLT`` = 1,
       ``TRACK_EN`` set and a valid entry.
     - ``top_soft_policy_track``
   * - 39
     - A codeword's best read is kept as its offset code and expanded again
       when valley search or a soft centre needs it. A retry-table commit
       after the pilot's best read at entry 3 (-10) moves the probes to a set
       that was never read, with the base point of the -10 read. A valley
       search of another page of the die changes the learned set behind a
       best read at code 16, and a commit in the walk makes a later entry
       equal to a set read before without being skipped.
     - serious
     - A tracking read is kept as the tracking set itself, which the context
       holds in ``work`` and, for soft centres without valley search, in
       ``alt``. A best read at a retry entry is expanded with the page levels
       of the retry walk. The register block keeps the retry table of before
       the latest commit (``reg_retry_kept``), and every kept retry code, and
       the walk, carries a generation bit, so a code read before a commit is
       expanded from that copy and the walk compares a new entry with the
       sets actually read. Exact over one commit per page recovery, and the
       specification states the rule for more.
     - ``top_engine_commit`` (a commit between the best retry read and valley
       start, and a best read at the learned set while another page moves
       it) and ``top_engine_commit_walk`` (a commit in the walk)
   * - 40
     - Retry and tracking reads are expanded before they wait in the request
       queue. While the channel holds ``m_req_ready`` low, a commit makes the
       queued requests go out after it with the old offsets, and a success
       of such a read stores a code that now names other offsets.
     - serious
     - A commit sends every queued read at a retry entry that was expanded
       before it back to the engine as a refresh, which expands it again and
       queues it again without counting it twice.
     - ``top_engine_commit_queued`` (a commit while requests are held)
   * - 41
     - All 8 contexts are busy and a soft-policy job is admitted. The
       allocation register fills, no context frees, and no outcome is taken
       while the register is full, so no page can finish.
     - serious
     - An allocation is pushed only when a context is free, and the register
       reserves that context. Admission of a soft-policy job and the first
       read of an ``auto`` job wait until then.
     - ``top_engine_queues_full`` (a ``soft3`` job and two ``auto`` jobs
       admitted while all 8 contexts are busy)
   * - 42
     - The start event of a soft sequence waits for its turn while the
       centre read fails at once. Start and end are separate requesters, so
       the end can be served first, and the context then waits for an end
       that has passed.
     - serious
     - A soft start needs no pass. The soft queue offers no start while a
       sequence runs or its end waits, so an end is always served after its
       start.
     - ``top_engine_queues_full`` (soft reads answered with FAIL a few
       cycles after their request, during response bursts)
   * - 43
     - Both codewords of a read succeed and the channel sends the OK
       response 2,000 cycles later. A context freed at its last record is
       taken by the next job, and the late response is taken as that job's.
     - serious
     - A context stays in use until all its codewords are completed with no
       read in flight, and a read ends only with its response and the
       outcomes of its delivered codewords. It is not reused while its
       tracking update waits.
     - ``top_engine_wait_table`` (late responses with a job waiting for the
       context)
   * - 44
     - Only outcomes of a success wait for the empty completion register. An
       erased codeword's outcome right behind another page's success writes
       the full register, and a record is lost.
     - serious
     - Every event that can complete a codeword (an outcome that is written
       or erased, a soft end, a pass at the end of the ladder) takes the
       completion register by a rotating reservation.
     - ``top_engine_same_cycle`` (an erased codeword behind a success)
   * - 45
     - A context's tracking update waits in the sequencer while the cache is
       busy, and ``RLT_FLUSH`` of its die is written. The stale bits cover
       only reads in flight, so the update is applied after the flush with a
       code read before it.
     - minor
     - ``tkn_rrs_track`` drops a pending update of a flushed die, or one
       naming a retry entry at a commit.
     - ``top_engine_commit`` (a flush while an update waits behind an aging
       sweep)
   * - 46
     - The service bound at the ports leaves out cycles in which a
       completion record waits to be written, which cannot be seen at the
       ports, so no top-level test can check it.
     - minor
     - Responses of pages in recovery wait in a queue of 8 (one read in
       flight per context), so the specification states that such a
       response is taken in the cycle it is offered unless a response of a
       ``hard`` job is held ahead of it. The bound checker asserts the
       internal bound of every event source.
     - ``top_engine_queues_full`` (the longest wait for ``s_rsp_ready``,
       with slow output and with the AXI slave always ready), bound
       assertions in the ``tkn_rrs`` checker
   * - 47
     - A page reads retry entry 0 (-4). Entry 1 also holds -4 and is
       skipped, and the read at entry 2 (+6) waits in the request queue while
       the channel holds ``m_req_ready`` low. A commit changes entry 1 to -8.
       The specification has the next retry read take entry 1, the first
       entry after entry 0 whose offsets in the new table differ from every
       tried set. The refresh scans again from entry 2 and reads +6, so -8 is
       never read.
     - serious
     - A refresh scans from the entry after the walk's previous retry read,
       the first candidate of the scan that chose the read. The refreshed
       read's own entry is not a tried set, because it was never sent.
       Made as proposed.
     - ``unit_rrs`` (``ladder_commit_waiting``), ``top_commit_scan``
   * - 48
     - A retry read at entry 2 (-6) gets a FAIL, and its repeat waits in the
       request queue. A commit changes entry 9 only. The repeat goes back as
       a refresh, the scan from entry 2 finds -6 equal to the tried set of
       the failed read, and the walk goes on to entry 3 without the repeat
       that the specification requires after a FAIL. If the commit changes
       entry 2 to -20 instead, the refresh reads -20 while the recovery model
       repeats at -6.
     - serious
     - A repeat is refreshed by expanding its entry again, as a tracking read
       is, with no skip test. The specification states that a repeat reads
       its entry on the table it is sent with, and the model follows it. The
       walk keeps one generation per entry, so the specification must also
       say whether the set of the failed read stays a tried set. Fixed the
       other way: a repeat is never chosen again and sends the failed read's
       offsets, whose set stays the tried set of its entry, as the
       specification now states and the model does.
     - ``top_commit_repeat`` (commits from 3 cycles before the FAIL
       response to past the repeat, behind a held first read and while the
       repeat is held); ``top_commit_track_repeat`` for the repeat of a
       tracking read (row 58)
   * - 49
     - Firmware writes ``TABLE_COMMIT`` every 64 cycles while it steps
       through retry settings, and a walk's scan needs more than 64 cycles
       (it can take about 130). Every commit restarts the scan, so it never
       gives a result. The table unit serves one operation at a time, so the
       valley starts, soft centres and learned-set writes of the other
       contexts wait behind it, and every page in recovery stops until the
       commits stop. The specification gives no bound for this.
     - minor
     - A written commit is held pending in ``tkn_reg`` and taken by
       ``tkn_rrs`` only between two operations of its table unit, so no
       scan restarts and a commit waits at most one scan. The specification
       bounds the take at 80 cycles after the write.
     - ``top_commit_storm`` (a commit every 32 to 64 cycles while eight
       pages recover), ``unit_rrs`` (a commit in every cycle of a scan), the
       take bound asserted in the checker of ``tkn_rrs``
   * - 50
     - A soft codeword arrives with a beat in every cycle. The registered tag
       lookup says that it is soft no earlier than the cycle of its fourth
       beat, but the soft stream group of the architecture still gives
       ``ing_sfb_start`` at the first beat, so a testbench or checker of
       ``tkn_sfb`` written from it expects the start three cycles early.
     - minor
     - The group gives the start with the registered lookup, no earlier than
       the cycle of the fourth beat and before the first column block, with
       start, column blocks and end in the order that the ``tkn_ing``
       checker asserts.
     - The start is given for the first beat, after the ingest pipeline
       with the registered lookup; ``unit_ing`` and the ``tkn_ing`` checker
       check the order
   * - 51
     - An APB read of ``CNT_READS`` runs in the setup cycle from ``paddr``
       through ``tkn_reg`` to ``reg_out_cnt_idx``, through the counter
       multiplexer of ``tkn_out`` to ``out_reg_cnt_data``, and back into the
       read-data register of ``tkn_reg``. Each block is timed alone, so
       ``paddr`` may arrive at 3.75 ns, each of the two kept paths may take
       5 ns and the last segment 8.75 ns, 22.5 ns against the 12.5 ns period,
       and both blocks still report positive slack. The bin counters of
       ``tkn_sfb`` form the same chain.
     - serious
     - Give ``reg_out_cnt_idx``, ``reg_sfb_bin_idx``, ``out_reg_cnt_data``
       and ``sfb_reg_bin_data`` port delays of their own in both blocks,
       which together with the 3.75 ns of ``paddr`` add up to one period, or
       time the assembled chain in OpenSTA from the blocks' timing models.
     - The ports have settle times of their own (Port timing in
       ``doc/architecture.rst``): the index 5.25 ns, the counter data
       8.25 ns. ``make elab-blocks`` checks that each kept path's output
       settles after its inputs, and ``make pnr`` of ``tkn_out``,
       ``tkn_sfb`` and ``tkn_reg`` times each part
   * - 52
     - A kept path gets the 5 ns between two 3.75 ns port budgets, which
       holds only when the neighbours on both sides launch and capture at
       bare flops. The column on ``cbm_out_rd_data`` leaves the 2:1
       multiplexer of ``tkn_cbm`` and goes straight into the CRC tree of
       ``tkn_out``, which times it from an arrival at 3.75 ns, so the tree may
       take 8.75 ns. The multiplexer may take 5 ns, and the path then needs up
       to 17.5 ns although both blocks pass. The AXI readies that ``tkn_reg`` passes on
       from ``m_axi_awready``, ``m_axi_arready`` and ``m_axi_wready`` into
       the channel logic of ``tkn_out`` and ``tkn_sfb`` are further cases. No
       check finds a port with logic on both sides.
     - serious
     - Register the far side of every kept path, or give it a port delay
       that includes the feedthrough (8.75 ns on ``cbm_out_rd_data`` in
       ``tkn_out``). ``make elab-blocks`` lists the ports that are driven
       through logic and those that feed logic, and fails on a connection
       with logic on both sides.
     - Every output now settles within 30% of the period, as every input
       assumes, so a connection may carry logic on both sides and the check
       of such connections is not needed. The outputs of the kept paths
       settle by their budgets (Port timing in ``doc/architecture.rst``),
       which ``make elab-blocks`` checks against the paths it finds;
       ``make pnr`` times them in each block
   * - 53
     - Every block assumes that its inputs hold for 0.3 ns after the edge,
       but guarantees only 0.1 ns on its outputs (a minimum output delay of
       -0.1 ns). A flop of ``tkn_rlt`` that drives ``rlt_rrs_lu_ready`` may
       change 0.1 ns after the edge and pass, while ``tkn_rrs`` repairs hold
       on that input against 0.3 ns. The 0.2 ns between them, and the 0.2 ns
       by which a block's latency figure may differ from its measured
       insertion delay, are counted by neither block, so two blocks that
       each pass can fail hold between them at the fast corner.
     - serious
     - Set the minimum output delay to -0.3 ns, so that every output holds
       as long as every input is assumed to, or lower the minimum input
       delay to 0.1 ns, and keep a margin for the tolerance of the latency
       figure on one side.
     - The minimum output delay is now -0.3 ns. The latency figure is gone
       (row 54), and what neither block counts is the skew between a
       neighbour's flop and that neighbour's reference flop, which the
       layout report prints for each block
   * - 54
     - The port delays refer to a virtual clock with one latency, the
       block's insertion delay at the slow corner. At the fast corner the
       block's own flops see about half of it (0.317 against 0.612 ns in
       ``tkn_out``), so the outputs are held against a capture edge 0.3 ns
       too late, and ``tkn_out`` failed hold on 78 outputs by 0.093 ns after
       routing. A fast-corner figure instead would let slow-corner hold
       repair pad every input.
     - serious
     - Give every port delay against the clock pin of one flop of the
       block (``-reference_pin``), whose propagated arrival OpenSTA takes
       at each corner, and report that flop's arrival beside the block's
       mean.
     - ``make pnr`` of every block
   * - 55
     - An input is assumed to arrive 3.75 ns after the edge, but an output
       was only required 3.75 ns before the next edge. A block could drive
       an output through logic until 8.75 ns while its neighbour assumed
       3.75 ns and spent 8.75 ns more on its own logic, and both blocks
       passed.
     - serious
     - Require every output to settle within 30% of the period (a maximum
       output delay of 8.75 ns), the time every input assumes.
     - ``make pnr`` of every block. The minimum output delay is now -0.3 ns. The layouts of ``tkn_cnu``
       and ``tkn_reg`` ran with -0.1 ns. The tolerance of the latency figure
       is not yet covered
   * - 56
     - A lower page's codeword 1 succeeds on the probe of level 1 at +4 and
       completes with ``LEVEL_CODE`` 16 and offsets +4 and 0. Its tracking
       entry gets code 16, but probes do not write the learned set, which
       still holds zeros or an older valley result. The next page of that
       block group makes its tracking read at a set that never succeeded,
       and the tracking cache no longer holds the last good set.
     - serious
     - A probe success writes the probe set, on the levels of the page type
       only (row 32), to the die's learned set in the cycle of the engine
       pass that serves the outcome, with no table operation. When a valley
       result meets it on one die in the same cycle, the probe's levels are
       written last. A pilot that succeeds on a probe now writes the learned
       set too, and only the valley result of row 25 is left out.
     - ``unit_rrs`` (``ladder_probe_learn``, a success of codeword 1 on a
       probe with the learned set checked at the next probe and after the
       final read; ``ladder_pilot_done``, the pilot's success and a later
       tracking read at code 16), ``a_learned_writes`` in the checker of
       ``tkn_rrs_table``, ``top_recovery_pilot_success``
   * - 57
     - Completions are held back and eight ``hard`` jobs have given up
       codewords after their repeats, so the batch queue is full. A ninth
       job's repeat delivers every codeword, but its response stalls, because
       the response port's ready counted every codeword with a repeat behind
       it, delivered or not. Every response behind it, of pages in recovery
       too, waits for the completion ring.
     - minor
     - The stall counts only codewords without a delivery mark registered
       before the response is processed, so the ready still comes from flops
       alone. Ingest marks a codeword before its read's response can be
       processed, so a read with every codeword delivered is never held. A
       response that gives one up still waits, and cannot hang: the batch
       queue drains through the completion arbiter, which serves it at least
       every fourth record, and nothing on that path waits for the response
       port. The specification states the hold and its bound of 32 records.
     - ``unit_rrs`` (``batch_full``: delivered repeats pass the full queue,
       a mark in the processing cycle holds one cycle, a given-up read waits
       and ends within 32 records; every case of ``hard`` jobs checks when a
       response is held). At the top level, no first read of a new job
       goes out while the batch queue is full, so the tests post the jobs
       to be held first and keep their repeats waiting for data while
       eight failing jobs of eight codewords fill the queue.
       ``top_rsp_hold_bound`` and ``top_rsp_backpressure`` hold a given-up
       response and see every hold end within 32 records.
       ``top_rsp_hold_marks`` holds the response whose codeword 1 is
       delivered last and releases it, but fails after that: with the
       queue full again and no record written, the response of the repeat
       that delivered every codeword (seed 54), or a response of the page
       in recovery ahead of it (seed 53), waits for ``s_rsp_ready`` until
       records are written, so this row's case still fails at the top
   * - 58
     - A page's tracking entry names retry entry 0 (set F), and the tracking
       read at F gets a FAIL. A commit that puts an untried set M into entry
       0 and F into entry 1 lands from 3 cycles before to 4 cycles after the
       FAIL response is taken. The queued repeat is refreshed like a first
       tracking read and goes out at M, 14 cycles after the response instead
       of 7, and the walk then reads F again at entry 1. In a second case, a
       retry read at entry 0 gets a FAIL, a commit gives entry 0 other
       offsets and the repeat at the old set succeeds. Its grant clears the
       stale marks, so the tracking entry gets code 0, which names offsets
       that were never read, and the next page of the block group makes its
       tracking read there.
     - serious
     - A repeat is never refreshed and sends the set that the context still
       holds from the read it repeats, so the walk skips that set as tried.
       A grant clears the stale marks of its context only for a read that
       is not a repeat, so a repeat's tracking update is dropped when the
       read it repeats was sent before a commit or a flush of its die. The
       specification states both, with the tracking read's repeat as an
       example, and the recovery model keeps the send time of the repeated
       read for the drop rule. No flop is added.
     - ``top_commit_track_repeat``, ``unit_rrs``
       (``ladder_commit_track_repeat_0`` and ``_1``,
       ``ladder_commit_retry_repeat``, the dropped update checked at the
       update port), ``a_offer_repeat_set`` in the checker of
       ``tkn_rrs``, ``top_commit_repeat`` (the second case), and
       ``top_rsp_dropped_update``, which tells the dropped update apart at
       the request port after a commit and after a flush of the die
   * - 59
     - Every output must now settle within 30% of the period. The ready of
       the response port, ``s_rsp_ready``, goes from the registered response
       tag through the tag table's delivery marks, which the hold of a
       ``hard`` job's response (row 57) looks at, and ``make synth`` gives
       it -0.900 ns at the slow corner against that budget.
     - serious
     - The response stage registers the entry of the response's tag with
       the tag: owner, context, job, mask and the delivery marks taken so
       far, masked and cleared on a FAIL. The entry is looked up on the
       arriving tag in the cycle it is accepted, with that cycle's mark
       and issue. While the response is held, the marks that arrive are set
       into the copy, and a reissue of the tag after the response has left
       replaces it, so the copy equals the table's entry in every cycle and
       every port behaves as before, cycle for cycle. ``rsp_dlv_s1`` is the
       copy's marks with this cycle's mark. The repeat bits of the
       response's job, the only other lookup that reached the ready, are
       registered the same way in ``tkn_rrs_hard``. ``s_rsp_ready`` then
       comes from 30 flops (the port-open flag, the valid, owner, mask and
       marks of the response, its job's repeat bits and the two queue
       readies) through an AND per codeword, an eight-input OR and the
       stall terms, with no table lookup and no tag decode. ``make synth``
       gives it +2.319 ns at the slow corner.
     - ``a_rsp_entry_copy``, ``a_rsp_marks_copy`` and ``a_rsp_dlv_lookup``
       in the checker of ``tkn_rrs_req`` and ``a_repeat_copy`` in the
       checker of ``tkn_rrs_hard``, checked in every cycle of ``unit_rrs``
       and the top-level tests; the first two also proved in
       ``formal-rrs_req``. ``unit_rrs``, ``top_hard_batch_full``,
       ``top_commit_repeat``, ``top_commit_track_repeat``,
       ``top_hard_fail``, ``top_recovery_retry``, ``top_recovery_track``
       and ``top_recovery_random`` pass unchanged, and ``make synth``
       times the ready
   * - 60
     - The placement of ``tkn_cnu`` with its 8 lane groups as abstracts
       gives -1.95 ns of setup from ``lsd_cnu_rd_pos_s2`` through lane group 7
       to ``cnu_lsd_rd_msg_s2``. The position reaches every group across the
       4,040 um die in 3.25 ns and the lane arc takes another 2.96 ns, while
       the message must still cross ``tkn_lsd`` to an s3 flop in the same
       cycle. The write message and the edge sign take the same path from
       ``lsd_cnu_wr_pos_s2``, ``lsd_cnu_wr_set_s2`` and
       ``lsd_cnu_wr_sign_s2``.
     - serious
     - Each lane group registers its own copies of the s2 tags and signs
       from their s1 sources, and of the row-data write-back set, so that
       every output of a group starts at its own flops. The s1 to s2 stage
       has no enable, and the copies reset as the originals do, so the ports
       of ``tkn_lsd`` are unchanged. The tag broadcast now ends at a flop
       with 4.50 ns for the wire, and the messages leave ``tkn_cnu`` by
       6.25 ns.
     - ``unit_lsd`` (RTL, macro-tiled and reversed views), the soft
       top-level tests, ``make elab-blocks`` (no input-to-output path left
       in ``tkn_cnu`` or ``tkn_cnu_lanes``). The layout of ``tkn_cnu`` has
       not been run since.
   * - 61
     - A page in recovery makes its best read of a codeword at retry entry
       E, then waits for the soft decoder while several retry-table commits
       land (five between the end of its walk and its first soft read, in
       ``top_recovery_mix_tables`` seed 71). Its soft sequence is centred on
       offsets that were never read (+4 sent where the best read used -8).
       The best read keeps only its offset code, and the sequencer resolves
       that code through the two kept tables when the soft sequence copies
       its working offsets, so after an odd number of later commits neither
       table holds the set that was read. The specification keeps the offset
       set of every best read and states the parity rule only for tried
       sets and the valley base, and it does not say when a soft sequence
       that waits for the soft decoder starts. The recovery model resolves
       the centre at the end of the step before, so it disagrees with both.
     - minor
     - Every context keeps the offsets of each codeword's best read as its
       request carried them (56 bits a codeword, only in builds with the
       soft path), and the soft centre is copied from there with no table
       operation, so later commits cannot change it. The specification
       states when a waiting soft sequence starts and what it latches, and
       the recovery model follows it.
     - ``top_commit_soft_centre`` (one, two and three commits between the
       best read and the first soft read), ``top_recovery_mix_ring`` (seeds
       81, 82), ``unit_rrs``, the centre assertion in the checker of
       ``tkn_rrs``
   * - 62
     - Eight failing ``hard`` jobs of eight codewords fill the batch queue
       while no completion record can be written. A ``hard`` job whose
       repeat delivered its one codeword intact then has its response held
       at the port for 7,309 cycles, until records are released, and the
       response to a recovery read of an ``auto`` page waits 7,308 cycles
       with no ``hard`` response held ahead of it. The specification holds
       only a response with an undelivered codeword, and accepts a recovery
       response in the cycle it is offered unless a ``hard`` response is
       held ahead of it.
     - serious
     - The response stage took every response before it could look up its
       tag, and held one that gave a codeword up only after taking it, so
       the ready fell for whichever response came next. The tag table now
       marks the reads that repeat a ``hard`` job's first read, and the
       registered ready is low only while the batch queue is full and such
       a read is outstanding with a codeword not yet delivered. A response
       offered then is taken in its second cycle unless it gives a codeword
       up itself.
     - ``top_rsp_hold_marks`` (seeds 53, 54, 61, 62), ``top_hard_batch_full``,
       ``formal-rrs_req``, the hold assertions of the request checker
   * - 63
     - A slot granted to ingest ahead of a request, through a registered
       grant buffer: after reset S1 and S2 wait in the buffer, codeword A
       fills S0, and at A's last beat the buffer refills with S3 before A's
       route reaches ``tkn_cbm``. A then waits for a decision slot with none
       free, B to D fill S1 to S3, and TREADY drops for good.
     - serious
     - No slot is granted ahead. Ingest asks from a flop once a codeword's
       kind is known and gets its slot from a flop of ``tkn_cbm`` within the
       first column block, and a freed slot still goes to a waiting decision
       word first.
     - ``unit_cbm`` (``grant_order``), ``unit_ing`` (``full_rate_from_reset``),
       ``top_full_rate_backpressure``, ``top_throughput``, the Murphi cycle
       model with the registered grant, ``formal-cbm``
   * - 64
     - Outputs settle at 3.75 ns and inputs were assumed at 3.75 ns, so the
       route between two blocks got no time. Outputs hold 0.3 ns and inputs
       needed 0.3 ns, so 0.2 ns of skew between two trees fails hold while
       both blocks pass.
     - serious
     - Inputs are assumed to arrive at 5.0 ns and to hold 0.1 ns, leaving
       1.25 ns of setup and 0.2 ns of hold for the route and the skew.
     - ``make pnr`` of the blocks that ran with the new port delays (README,
       Place and route). The other blocks have not run with them.
   * - 65
     - Retry entries are read one per cycle through a registered port while
       a commit is seen in the cycle each entry is read: old e0 = L is
       skipped, the commit lands, new e1 = L is skipped again and e2 is
       chosen, a set neither table gives alone.
     - serious
     - A commit is held pending in ``tkn_reg`` and taken only between two
       operations of the table unit, so a scan compares on one table. A
       request carries the offsets its scan compared, and they are not read
       again.
     - ``unit_rrs`` (a commit written in every cycle of a scan),
       ``top_commit_scan``, ``top_commit_storm``, the scan assertions of the
       checker of ``tkn_rrs``
   * - 66
     - APB wait states with PREADY wired from the reset synchronizer return
       the previous read's data. With real wait states, a reset between the
       setup phase and PREADY leaves the master in its access phase, no
       fetch starts and PREADY stays low. A bin-counter read with
       ``TKN_SOFT=0`` waits on a unit that is not there.
     - serious
     - PREADY comes from a flop of ``tkn_reg`` that reset clears, a fetch
       starts in any cycle with PSEL high and none outstanding, and
       ``tkn_reg`` answers the addresses of absent units itself. Remote
       ranges take two wait states.
     - ``unit_reg`` (``remote``), ``top_apb_remote``,
       ``top_soft0_apb_remote``, ``top_rlt0_apb_remote``, ``top_reset_apb``
   * - 67
     - A conversion starts at t with LLR table 5 after one with table 2. The
       registered table read lands at t+2, but column 0 arrives at t+2 with
       the ready high, so 128 LLRs use table 2.
     - serious
     - ``tkn_sfb`` drops its conversion ready when a conversion starts and
       raises it only once that conversion's table is in its own register.
       The commit point is the cycle in which ``tkn_reg`` serves the read.
     - ``unit_sfb`` (a commit in each cycle around a grant),
       ``top_soft_llr_switch``, ``top_soft_llr_commit_sweep``, the
       conversion assertions of the checker of ``tkn_sfb``
   * - 68
     - The clock tree step of ``tkn_reg`` inserted 6,025 hold buffers for
       6,342 endpoints. OpenSTA on its synthesized netlist at the fast
       corner, with an ideal clock, finds 2,842 outputs launched straight
       from flops (about 0.13 ns after the edge) that must hold 0.3 ns, and
       8,449 flop-to-flop transfers with no logic between them under the
       flow's 0.2 ns hold margin (none under a 0.1 ns margin).
     - minor
     - Most of those outputs were the flat retry, LLR and threshold tables,
       which no longer cross the boundary (1,583 port bits instead of
       4,045). The margin stays, because the layouts that finished used
       most of it after extraction. The reason is kept in
       ``syn/tkn_top.sdc``.
     - The layout of ``tkn_reg`` has not run since
   * - 69
     - A soft read is cut short, and its response comes a few cycles after
       its last beat. With the two cycles that the skid buffer and the
       registered job-table read add to ingest, the sequencer releases the
       soft working set in the same cycle as ingest ends the read, and the
       builder's write of the last merged column lands after the set is
       free.
     - serious
     - Fixed. A fixed quiet window after the response was not enough, because
       the last beat of a one-beat soft read can wait in the skid buffer
       behind a hard codeword that waits for its slot for as long as every
       slot is held. ``tkn_ing`` now sends ``ing_rrs_soft_busy`` from a flop,
       high while it may hold a beat of a soft read, and the sequencer asks
       for the conversion or releases the set only when no soft read is open,
       the flag is low and 4 further quiet cycles have passed for the last
       merged column.
     - ``top_soft_skid_slot_wait`` (a one-beat last read and a one-beat
       centre read behind a hard codeword of 8 beats with every write held;
       it failed on the tree before the fix), ``top_soft_stream_error``,
       ``unit_rrs`` (every third soft read held 20 cycles in ingest with the
       flag up), ``unit_ing`` and the soft-busy assertions of the checkers
       of ``tkn_ing`` and ``tkn_rrs_soft``
   * - 70
     - ``RR_SPLIT`` changes ``STEP`` from 3 to 4 about 770 cycles after the
       response to a page's last retry read. The last codeword of that read
       takes 8 decoder iterations, so its outcome is served 1,180 cycles
       after the response, and only then does valley search start and take
       ``STEP`` 4. "Latched when a step starts" gives no cycle, so firmware
       cannot tell whether a write takes effect, and the recovery model
       guessed a window of 256 cycles after the response.
     - minor
     - A tracking, retry or valley step takes ``RR_SPLIT`` and
       ``PAGE_LEVELS`` as they were when the response to the page's latest
       read was accepted. Each context samples them beside the engine in the
       cycle after each of its responses, so a write whose access phase ends
       in the cycle of the response or earlier takes effect, and a later one
       does not.
     - ``unit_rrs`` (``ladder_split_latch``: a write one cycle after the
       response and one in its cycle, with the outcomes held back),
       ``top_recovery_mix_ring``, ``top_recovery_settings``,
       ``top_step_settings``
   * - 71
     - The routed layout of ``tkn_cbm`` failed setup by 0.046 ns at the slow
       corner from input ``ing_cbm_wr_col[6]`` through the slot and port
       selection and a long buffered wire to the write address of a slot
       macro, and hold by 0.048 ns at the fast corner from input
       ``ing_cbm_wr_data[27]`` to the data pins of a slot macro. The inputs
       arrive at 5.0 ns with a hold of 0.1 ns, and the 16 slot macros are
       spread over the 3,200 um die, so a path from an input pin straight
       into them cannot close.
     - serious
     - Fixed. ``tkn_cbm`` registers the ingest write (enable, column, data
       and the chosen slot) before the slot selection and the macros, and
       registers the done with its slot and fields, so every macro write pin
       is driven from a flop of ``tkn_cbm`` and a slot changes owner only
       after its last column is written. Slot tracking and the grant still
       follow the ports, and a finished slot stays with ingest for the one
       cycle in between. A copy start now comes two cycles after the done,
       within the 4 cycles that ingest holds the syndrome.
     - ``unit_cbm``, ``make formal-cbm``, ``make elab-block-tkn_cbm``, the
       registered-write and ownership assertions of the checker of
       ``tkn_cbm``, ``top_clean_page``, ``top_corrected_page``,
       ``top_throughput``, ``top_full_rate_backpressure``,
       ``top_soft_hard_traffic``, ``top_soft_skid_slot_wait``,
       ``top_random``, and ``make pnr`` of ``tkn_cbm``, which passed.
   * - 72
     - A set carried into a later recovery step keeps the levels of the step
       that made it. A walk on levels 1 and 5 has its best read at retry
       entry 4 (-6 on every level), and ``PAGE_LEVELS`` moves the lower page
       to levels 2 and 6 before the response to the walk's last read; the
       first probe is ``[-6 -4 0 0 -6 0 0]`` instead of
       ``[0 -10 0 0 0 -6 0]``. After a failing valley search on levels 1, 3
       and 5, a soft sequence that latched levels 1 and 5 reports
       ``[-8 0 -8 0 -8 0 0]`` instead of its centre read's
       ``[-8 0 0 0 -8 0 0]``.
     - serious
     - Fixed. Every read keeps the full seven-level set that its table
       operation read, and its code. A hard read is sent on its step's
       latched levels, a soft sequence sends its centre on its own, and a
       record reports the set as sent. The valley base is the full set of
       the pilot's best read. A tracking read keeps its code and full set
       whatever offsets it sent.
     - ``unit_rrs`` (``ladder_base_levels``, ``ladder_soft_levels``,
       ``ladder_track_zero``), the offer and centre assertions of the checker of ``tkn_rrs``,
       ``top_level_valley_base``, ``top_soft0_level_valley_base``,
       ``top_level_soft_record``, ``top_recovery_valley_base``,
       ``top_recovery_soft_centre``, ``top_recovery_settings``
   * - 73
     - After two retry-table commits the retry walk reads a set it has
       already tried. Entry 0 is read at ``[-2 0 0 0 -2 0 0]``, then two
       commits put -9 into entry 0 and -2 into entry 1. The walk takes
       entry 0 from the active table by the parity of the commits, compares
       entry 1 with -9 and reads ``[-2 0 0 0 -2 0 0]`` again. With more
       commits it can skip a set never read, and a valley base at a retry
       entry can be a set never read.
     - serious
     - Fixed. ``tkn_rrs_table`` keeps the full set of every retry read of a
       walk, 13 per context, the most a walk can make while it leaves room
       for valley search. The scan that chooses an entry writes its slot,
       and later scans read the slots one per cycle and compare on the
       walk's levels. A best read at a retry entry names its slot for the
       valley base. The kept copy of the retry table is removed. The scan
       and commit bounds are unchanged.
     - ``unit_rrs`` (``ladder_commit_twice``, ``ladder_commit_scan``), the
       scan and slot-depth assertions of the checker of ``tkn_rrs_table``,
       ``top_level_two_commits``, ``top_soft0_level_two_commits``,
       ``top_commit_parity``, ``top_commit_scan``, ``top_commit_storm``
   * - 74
     - ``CQ_SIZE`` 1 (room for one record) and a ``hard`` read with
       ``CW_MASK`` 0x03. ``tkn_reg_jq`` waits for room that the ring never
       gives, and its busy flag keeps ``STATUS.IDLE`` clear with no job
       counted. After ``CTRL`` is written 0, ``STATUS`` reads 0 and
       ``CQ_SIZE`` writes are ignored until reset. The same happens with
       ``CQ_SIZE`` 3 or less and any write job or eight-codeword read.
     - serious
     - Fixed. A descriptor that needs more than ``N - 1`` records halts the
       job ring at its last fetch beat, as a fetch error does
       (``JQ_HALTED``, ``JQ_ERR``, no completion, ``JQ_FETCH`` stays).
       Nothing of it is kept, so ``IDLE`` follows jobs in flight and open
       transfers. You enlarge the ring and write ``CTRL.JQ_RESUME``. A
       descriptor that fits waits for room as before.
     - ``unit_reg`` (``oversize``), the job-ring assertions of the checker
       of ``tkn_reg``, ``top_admit_oversized``,
       ``top_soft0_admit_oversized``, ``top_ring_min_size``,
       ``top_ring_config``, ``top_irq_rules``
   * - 75
     - Eight ``auto`` jobs on dies 0 to 7 each fail every hard read and go
       through the whole ladder, with reads answered 1,500 cycles after
       their requests, and a ninth ``auto`` job with a clean page is posted
       with them. Every ``auto`` job took a recovery context at its first
       read, and first reads and program requests leave one queue in job
       order, so the ninth first read went out about 40,000 cycles after
       admission, and every later job waited with it.
     - serious
     - Fixed. An ``auto`` page's first step runs without a context, like a
       ``hard`` page's, in one of 24 first-step entries (jobs in flight
       less contexts) that keep its first-step results until it takes a
       context. A job holds an entry or a context, never both, so while
       every entry is held a context is free or held by a page whose last
       record has been written, and a first read waits at most for a first
       step to end or for that context to come free. Pages whose first step
       ended failing take contexts in the order of their first reads (an
       age matrix), and a page still in its first step holds back none.
       A first design with 16 entries brought the wait for a recovery back
       once 24 pages failed, and one that chose a page from its pending
       masks in the same cycle missed setup by 36 ns in ``make synth``, so
       readiness is registered and each match is one-hot.
     - ``unit_rrs`` (``ladder_all_busy``, ``ladder_first_entries``,
       ``ladder_first_order``), the first-step assertions of the checker of
       ``tkn_rrs``, ``top_admit_auto_first_read``,
       ``top_soft0_admit_auto_first_read``, ``top_admit_many_failing``,
       ``top_soft0_admit_many_failing``, ``top_recovery_contexts_full``,
       ``top_recovery_order``, ``top_engine_queues_full``
   * - 76
     - A write job and a read job with ``AWREADY``, ``WREADY`` and
       ``BVALID`` each high in 30% to 100% of cycles, and SLVERR on the
       write of record 148 at edge E. ``tkn_reg_cq`` halts only when the
       response leaves the response buffer of ``tkn_reg_axi``, a cycle
       later, so the record it had already offered is loaded and
       ``AWVALID`` rises for record 149 at E + 2.
     - serious
     - Fixed. ``tkn_reg_cq`` stops offering a record while the ring is
       halted and while the failing response reaches it, and the waiting
       record goes out after ``CTRL.CQ_RESUME``. ``tkn_reg_axi`` holds back
       record addresses from the cycle in which the error is taken at the
       port until the ring has it, also while it waits behind another
       client's response. Stopping the offer in ``tkn_reg_cq`` alone still
       loaded a record at edge E.
     - ``unit_reg`` (``cq_err_burst``), the record-write assertions of the
       checkers of ``tkn_reg`` and ``tkn_reg_cq``, ``make formal-reg_cq``,
       ``top_admit_record_halt``, ``top_soft0_admit_record_halt``,
       ``top_axi_errors``
   * - 77
     - ``tkn_rst_sync`` keeps a second synchronized copy and says that it
       drives the APB ready, but ``tkn_top`` leaves that output unconnected
       (``PREADY`` is a flop of ``tkn_reg``, row 22), and the checker
       asserts on it.
     - minor
     - Fixed. The flop, the port and the checker's assertion are removed.
     - ``unit_common`` (``rst_sync``), ``make formal-rst_sync``, lint and
       elab of every build, ``top_reset_apb``, ``top_reset_first_cycle``
   * - 78
     - Eight ``auto`` pages in long recoveries hold every context, then a
       ``soft3`` job and a clean ``auto`` job are posted. The soft job waits
       at the head of the queue of first reads for a context, and holds back
       the ``auto`` job's first read and every later first read and program
       request until a recovery ends, about 40,000 cycles.
     - serious
     - Fixed. A soft-policy job leaves the head of the queue of first reads
       for its own in-order queue of job ids, one place per job in flight,
       and takes a context from there only while no page waits for one.
     - ``unit_rrs`` (``ladder_soft_waits``), the soft-queue assertions of the
       checker of ``tkn_rrs``, ``top_admit_soft_head``, ``top_soft_order``,
       ``top_soft0_policies``
