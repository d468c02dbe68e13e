Test plan
=========

Takin-ECC is verified by unit testbenches for the hardest units and by one
top-level testbench that runs every test on the default, ``TKN_SOFT=0`` and
``TKN_RLT=0`` builds. Expected values come from the C reference model over
DPI, from zlib's CRC-32 and from the testbench's own recovery model. The
bound checkers in
``dv/checkers/`` hold the concurrent assertions, which stay on in every run.
Four probes of the top-level testbench are bound to ``tkn_lsd``,
``tkn_cbm``, ``tkn_reg`` and ``tkn_sfb``. The first tells the scoreboard
whether each layered decode ended with all flags set or at the check after
iteration 20, which the scoreboard compares with the model at the
codeword's completion. The second counts the buffer-manager events that a
test must reach. The third reports the cycle and the table index of every
LLR table read that ``tkn_reg`` serves (``sfb_llr_rd_en``,
``sfb_llr_rd_idx``), and the fourth the cycle in which ``tkn_sfb`` accepts
each conversion request, so that a test can place an LLR commit against the
commit point of a conversion.

The tables below take the specification section by section. Each row names
a feature or rule, the tests that exercise it and the cover points that show
the test reached it. A row without a cover point rests on the checks of its
tests alone. Every test runs with ``make test-<name>``: ``top_*`` are
top-level tests and ``unit_*`` are unit tests, with the case or view of a
unit test in parentheses.

Cover points
------------

A cover point is a cover property in one of the bound files
``dv/checkers/tkn_*_cov.sv``, which ``dv/checkers/tkn_cov_binds.sv`` binds
to its unit by module name. Most cover points watch the ports of their unit,
so that they keep their meaning when the unit's internals change. The
exceptions are the read stalls of ``tkn_lsd`` and its entry to the check
after the last iteration, taken from its controller, the ring indices, job
count and halt flags of ``tkn_reg``, taken from the wires between its
register file and its ring logic, and the soft decoder's start and end in
``tkn_top``. The cover properties named ``cov_engine_*`` in
the recovery sequencer's checker also belong to this plan.

``make coverage`` runs the tests and then merges the coverage data files of
every unit and top-level run with ``verilator_coverage``. It fails in each
of these cases:

- a data file of a test is missing;
- the design's line or branch coverage is below 90%;
- a cover point in the tables below, or one named ``cov_engine_*``, was
  never hit;
- a cover point named ``cov_*`` is missing from the tables below.

Line and branch coverage count the RTL in ``rtl/`` only and are reported
per unit folder. An excluded line is listed with its reason in
``dv/coverage/exclusions.txt``. ``make ci`` runs the report after the tests
whose data it merges, so the suite runs once.

Clock and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - No port accepts or offers a transfer in reset or on the first two
       edges after it (Clock and reset)
     - ``top_reset_traffic``, ``top_reset_ports``, ``top_reset_apb``,
       ``top_soft0_reset_ports``, ``unit_common`` (``rst_sync``)
     - ``cov_reset_apb``
   * - Reset in mid-traffic on each port (Clock and reset)
     - ``top_reset_traffic``, ``top_reset_ports``, ``top_soft_reset``,
       ``top_soft_reset_phases``, ``top_write_reset``,
       ``top_recovery_reset``, ``top_soft0_reset_ports``
     - ``cov_reset_read_stream``, ``cov_reset_request``,
       ``cov_reset_axi_write``, ``cov_reset_axi_read``,
       ``cov_reset_host_stream``, ``cov_reset_write_stream``,
       ``cov_reset_soft_decode``
   * - A transfer offered in the first cycle after reset waits for its
       ready and is taken once (Clock and reset)
     - ``top_reset_first_cycle``, ``top_soft0_reset_first_cycle``,
       ``top_reset_apb``
     - ``cov_reset_first_apb``, ``cov_reset_first_read_stream``,
       ``cov_reset_first_host_stream``
   * - A read of a counter, bin counter or learned set held in its access
       phase through a reset of the block that falls in its setup phase or
       in either wait state, and a read of ``ID`` held through a reset:
       ``PREADY`` low in reset and on the first two edges after it, and the
       access completed after the reset as if the first cycle after the
       release were its setup phase (on edge 6, or edge 4 for ``ID``), with
       the reset value, in each of the three builds (Clock and reset,
       Register map)
     - ``top_apb_remote``, ``top_soft0_apb_remote``,
       ``top_rlt0_apb_remote``
     - none
   * - Drain without reset (Clock and reset)
     - ``top_drain``, ``unit_reg`` (``drain``)
     - ``cov_drained``

Descriptors and completion records
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - Every completion status (Completion records)
     - ``top_clean_page``, ``top_corrected_page``, ``top_hard_fail``,
       ``top_erased_page``, ``top_wrong_codeword_crc``,
       ``top_recovery_soft``, ``top_random``
     - ``cov_status_clean``, ``cov_status_corrected``,
       ``cov_status_recovered``, ``cov_status_erased``,
       ``cov_status_uncorrectable``, ``cov_status_crc_mismatch``
   * - Every completion flag (Completion records)
     - ``top_read_fail_cap``, ``top_axi_errors``, ``top_invalid_desc``,
       ``top_soft0_policies``, ``top_soft_spill_backpressure``
     - ``cov_flag_read_fail``, ``cov_flag_bus_error``,
       ``cov_flag_invalid``, ``cov_flag_unsupported``,
       ``cov_flag_stats_missing``
   * - Decoder field of the winning decode (Completion records)
     - ``top_clean_page``, ``top_corrected_page``, ``top_recovery_soft``
     - ``cov_decoder_none``, ``cov_decoder_bf``, ``cov_decoder_lsd``
   * - Invalid descriptors complete without a read (Descriptors)
     - ``top_invalid_desc``, ``unit_reg`` (``invalid``)
     - ``cov_flag_invalid``

Rings
-----

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - Fetch, admission with completion-entry reservation and wrap
       (Rings)
     - ``top_ring_wrap``, ``top_cq_full``, ``unit_reg`` (``ring_wrap``,
       ``cq_full``)
     - ``cov_job_ring_wrap``, ``cov_cpl_ring_wrap``, ``cov_cpl_ring_full``
   * - 32 jobs in flight (Rings)
     - ``top_jobs_in_flight``, ``unit_reg`` (``jobs32``)
     - ``cov_jobs_full``
   * - Records published in job order while written in any order (Rings)
     - ``top_recovery_order``, ``top_soft_order``, ``top_random``,
       ``unit_reg`` (``random``)
     - ``cov_cbm_soft_offer``
   * - Responses of ``hard`` jobs held while no record can be written (a
       halted completion ring that is not consumed, an AXI slave that takes
       no write address), then every codeword completed once in job order
       and responses of pages in recovery taken in the cycle offered
       (Rings, Service bound, Errors)
     - ``top_hard_batch_full``
     - ``cov_cpl_ring_halted``
   * - Rings of two entries, and a completion ring filled to exactly
       ``N - 1`` records on both sides of its wrap, with a job admitted
       only when the free entries reach its record count (Rings)
     - ``top_ring_min_size``
     - none
   * - Ring bases and sizes ignored while enabled or busy, a size write
       clearing only its own ring's indices, a base write keeping them, and
       ``JQ_TAIL`` and ``CQ_HEAD`` writes taken modulo ``N`` (Register map,
       Rings)
     - ``top_ring_config``
     - none
   * - A descriptor that needs more records than the completion ring can
       hold halts the job ring at it, with ``STATUS.IDLE`` set and the ring
       resizable, for a two-record read, a write job and an eight-record
       read, and runs after ``CTRL.JQ_RESUME`` (Rings, Errors)
     - ``top_admit_oversized``, ``top_soft0_admit_oversized``,
       ``unit_reg`` (``oversize``)
     - ``cov_job_ring_halted``

Read jobs
---------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - First read at the default levels, recovery ahead of first reads
       (First reads)
     - ``top_clean_page``, ``top_recovery_two_pages``
     - ``cov_ladder_first_read``
   * - An ``auto`` page's first step without a context: a clean ``auto``
       job's first read within 1,000 cycles of admission while eight pages
       hold every context, within one first step while 24 pages hold every
       first-step entry, and ``hard``, ``auto`` and write jobs behind a soft
       job that waits for a context (First reads, Recovery)
     - ``top_admit_auto_first_read``, ``top_soft0_admit_auto_first_read``,
       ``top_admit_many_failing``, ``top_soft0_admit_many_failing``,
       ``top_admit_soft_head``, ``unit_rrs`` (``ladder_all_busy``,
       ``ladder_first_entries``, ``ladder_soft_waits``,
       ``ladder_first_order``)
     - none
   * - Every stream error discards its codeword alone (Stream errors)
     - ``top_stream_errors``, ``top_soft_stream_error``,
       ``top_reset_first_cycle``, ``unit_ing``
     - ``cov_stream_unknown_tag``, ``cov_stream_not_in_mask``,
       ``cov_stream_repeat``, ``cov_stream_short``, ``cov_stream_long``,
       ``cov_irq_stream_error``
   * - One repeat in the first step, caps of 1 + 16 + 7 reads (Repeats
       and caps)
     - ``top_read_fail_cap``, ``top_recovery_caps``, ``unit_rrs``
     - ``cov_exit_first_repeat``, ``cov_exit_cap``, ``cov_fail_hard_read``
   * - Full tag pool and request port held (The channel read stream)
     - ``top_jobs_in_flight``, ``top_random``
     - ``cov_tags_full``
   * - A ``hard`` job's response is held at the port (``s_rsp_valid`` high,
       ``s_rsp_ready`` low) only while the batch queue holds eight entries,
       and for more than one cycle only while its own read would give a
       codeword up, with the last mark of a delivered repeat arriving in the
       cycle its response is offered (Service bound)
     - ``unit_rrs`` (``batch_full``)
     - ``cov_hold_given_up`` (a response that would give a codeword up,
       held at the port)
   * - At the ports, with the batch queue full and records released one
       at a time by the AXI slave: a response held while it gives up one
       codeword and the mark of another is still on its way, taken after
       the records that free the queue; a repeat that delivered every
       codeword not held with the queue full again; responses of a page in
       recovery taken in the cycle offered; every codeword completed once
       in job order (Service bound)
     - ``top_rsp_hold_marks``
     - ``cov_hold_given_up``
   * - The hold of a ``hard`` job's response ends within 32 records written
       to the completion ring, with eight codewords behind each entry of
       the full batch queue and the records of clean pages competing for
       the ring (Service bound)
     - ``top_rsp_hold_bound``
     - ``cov_hold_given_up``
   * - Responses of every kind (hard OK and FAIL, recovery, soft, program)
       taken in consecutive cycles, a response held in the cycle after the
       one before it was taken, each response taken exactly once and held
       unchanged while ``s_rsp_ready`` is low (Channel response port,
       Service bound)
     - ``top_rsp_backpressure``
     - none

Hard decoding
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - Erased, clean and decoded codewords (Hard decoding)
     - ``top_erased_page``, ``top_clean_page``, ``top_corrected_page``,
       ``unit_ing``, ``unit_cbm``
     - ``cov_cbm_out_erased``, ``cov_cbm_out_clean``
   * - Bit flipping stops early, at most 8 iterations (Bit-flipping
       decoder)
     - ``top_iter1_clear``, ``top_slow_codewords``, ``top_hard_fail``,
       ``unit_bfd``
     - ``cov_bfd_first_iteration``, ``cov_bfd_last_iteration``,
       ``cov_bfd_fail``
   * - Four hard slots, slot reuse and a held output (CRC check and output)
     - ``top_slot_collisions``, ``top_axi_backpressure``,
       ``top_throughput``, ``unit_cbm``
     - ``cov_cbm_slots_full``
   * - Read stream at full rate from reset while every AXI write is held
       and then trickles, with most codewords waiting for a decision word:
       ``s_rd_tready`` high through the first two codewords, the stream
       held back once the buffer is full, no deadlock and every codeword
       completed once in job order, in two rounds, the second after a reset
       (The channel read stream, CRC check and output)
     - ``top_full_rate_backpressure``
     - none
   * - CRC mismatch on a valid wrong codeword (CRC check and output)
     - ``top_wrong_codeword_crc``, ``top_recovery_wrong_codeword``,
       ``top_soft_wrong_codeword``, ``unit_out``
     - ``cov_status_crc_mismatch``, ``cov_exit_crc_mismatch``
   * - Policy ``hard`` ends at the first step (CRC check and output)
     - ``top_hard_fail``, ``top_read_fail_cap``
     - ``cov_exit_hard_policy``

Recovery
--------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - Tracking read, hit and miss (Recovery)
     - ``top_recovery_track``, ``top_recovery_stale_track``,
       ``top_soft_policy_track``, ``unit_rrs``
     - ``cov_ladder_track_hit``, ``cov_ladder_track_miss``
   * - Retry walk and its success (Recovery, Offset codes)
     - ``top_recovery_retry``, ``top_recovery_commit``, ``unit_rrs``
     - ``cov_ladder_retry_read``, ``cov_exit_retry``
   * - Retry-table commit written during the walk's comparisons, at offsets
       drawn over four seeds, and taken only after the scan ends (Recovery,
       Retry-table commits)
     - ``top_commit_scan``, ``top_engine_commit_walk``,
       ``top_engine_commit_queued``, ``unit_rrs`` (``ladder_commit_scan``,
       ``ladder_commit_waiting``)
     - ``cov_take_after_scan``
   * - Tried sets over two and three commits in one recovery compared as
       they were read, never read again, and a commit written just after a
       response (Recovery, Retry-table commits)
     - ``top_commit_parity``, ``top_level_two_commits``,
       ``top_soft0_level_two_commits``, ``unit_rrs``
       (``ladder_commit_twice``)
     - none
   * - A set taken from an earlier read sent on the levels of the step that
       takes it: a valley base after a ``PAGE_LEVELS`` write during the
       walk, a tracking read sent at all-zero offsets, and the soft record
       of a centre on fewer levels than the valley search (Recovery, Offset
       codes, Valley search, Soft decoding)
     - ``top_level_valley_base``, ``top_soft0_level_valley_base``,
       ``top_level_soft_record``, ``unit_rrs`` (``ladder_base_levels``,
       ``ladder_soft_levels``, ``ladder_track_zero``)
     - none
   * - A commit written before, during and after a walk's scan takes effect
       between table operations within 80 cycles, as ``TABLE_COMMIT`` bit 0
       shows, and the scan reads one table and is never started again
       (Retry-table commits)
     - ``top_commit_scan``, ``top_commit_storm``
     - none
   * - A ``TABLE_COMMIT`` write every 32 to 64 cycles for at least 20,000
       cycles while eight pages recover: every read checked against the
       recovery model, every codeword within the read caps and completed in
       job order, every take within the bound (Retry-table commits)
     - ``top_commit_storm``
     - none
   * - A shadow write while a retry commit is pending waits with ``PREADY``
       low until the commit has taken effect, and the commit copies the
       shadow of its own write (Retry-table commits, Concurrent requests)
     - ``top_commit_pending_write``, ``top_commit_storm``
     - none
   * - The soft centre is the best read's set as its request carried it,
       after one, two and three commits between the best read and the first
       soft read, with the last response held and with the soft decoder
       busy (Recovery, Soft decoding)
     - ``top_commit_soft_centre``
     - none
   * - A FAIL repeat of a retry read sends the failed read's offsets
       whatever commits land before it, and that set stays the tried set
       of its entry, with commits from before the FAIL response to past
       the repeat, behind a held first read and while the repeat is held
       (Recovery, Read failures during recovery)
     - ``top_commit_repeat``
     - none
   * - The same for the FAIL repeat of a tracking read whose code names a
       retry entry (Recovery, Read failures during recovery)
     - ``top_commit_track_repeat``, ``unit_rrs``
       (``ladder_commit_track_repeat_0``)
     - none
   * - A repeat that succeeds after a commit, of a read sent before it,
       updates no tracking entry naming a retry entry (Tracking cache)
     - ``unit_rrs`` (``ladder_commit_track_repeat_1``,
       ``ladder_commit_retry_repeat``, which check the update port).
       ``top_commit_repeat`` runs the case, but its next page reads the
       same set whether it comes from the tracking entry or from the walk.
       In ``top_commit_dropped_track`` the commit puts the default levels
       into entry 0, so the next page's walk skips entry 0 and a tracking
       read at code 0 would repeat its first read
     - none
   * - The same at the request port: after a repeat at retry entry 1 wins,
       the next page of its block group reads entry 0 of the walk when a
       commit that moves entry 1, a commit of the same table or a flush of
       its die landed before the repeat, and the set of code 1 from its
       tracking entry when none did; each winning record carries the code
       and offsets of its read (Tracking cache)
     - ``top_rsp_dropped_update``
     - none
   * - Valley search, its final read and the learned set (Valley search)
     - ``top_recovery_valley``, ``top_recovery_valley_base``,
       ``top_recovery_valley_fail``, ``unit_rrs``
     - ``cov_ladder_valley_read``, ``cov_ladder_valley_learned``,
       ``cov_exit_valley``
   * - Pilot success ends valley search (Valley search)
     - ``top_recovery_pilot_success``
     - ``cov_ladder_valley_success``
   * - A probe success writes its offsets to the die's learned set, so that
       code 16 names them (Valley search)
     - ``top_recovery_pilot_success``, ``unit_rrs`` (``ladder_probe_learn``,
       ``ladder_pilot_done``)
     - ``cov_probe_learned``
   * - Probes of a level one at a time in increasing offset order (Valley
       search)
     - ``top_recovery_probe_order``, ``top_recovery_valley_base``
     - none
   * - The earliest of equal best reads is the valley base and the soft
       centre (Recovery, Valley search)
     - ``top_recovery_base_tie``
     - none
   * - ``LEVEL_CODE`` 16 and a tracking update with code 16 on a probe
       success (Valley search)
     - ``top_recovery_pilot_success``
     - none
   * - Soft centre of a codeword without a best read: the pilot's best read,
       else the default levels (Recovery)
     - ``top_recovery_soft_centre``
     - none
   * - Soft sequences in increasing codeword index (Recovery)
     - ``top_recovery_soft``
     - none
   * - Soft step of policy ``auto`` and its failure (Recovery)
     - ``top_recovery_soft``, ``top_recovery_random``
     - ``cov_ladder_soft_read``, ``cov_exit_soft``, ``cov_exit_soft_failed``
   * - Tracking update only on success (Tracking cache)
     - ``top_recovery_track``, ``top_recovery_commit``, ``unit_rlt``
     - ``cov_exit_track_update``
   * - No tracking update on a success of the first-step repeat (Repeats
       and caps, Tracking cache)
     - ``top_recovery_repeat_track``
     - none
   * - Read failures during recovery, a second FAIL of a retry read ends
       the walk (Read failures during recovery)
     - ``top_recovery_read_fail``, ``top_soft_read_fail``, ``unit_rrs``
     - ``cov_exit_read_fail``, ``cov_fail_soft_read``
   * - A response after the page's last record, and the context kept until
       it arrives (Read failures during recovery)
     - ``top_recovery_late_response``
     - none
   * - Eight pages in recovery (Recovery)
     - ``top_recovery_contexts_full``, ``top_recovery_contexts_busy``
     - ``cov_contexts_full``
   * - Settings latched per step, and a step's settings taken at the
       response to the page's latest read (Recovery, Concurrent requests)
     - ``top_recovery_settings``, ``top_step_settings``,
       ``top_soft_settings``, ``unit_rrs`` (``ladder_split_latch``)
     - none
   * - Recovery engine internals
     - ``unit_rrs``, ``top_recovery_random``
     - ``cov_engine_*``
   * - Eight pages of mixed policies on eight dies in recovery at once, with
       retry-table and LLR-table commits, ``RLT_FLUSH`` and ``RR_SPLIT`` or
       ``SOFT_DELTA`` writes landing during tracking, retry walks, valley
       searches and soft sequences, random FAIL responses and stream errors,
       and a slow AXI slave (Recovery, Tracking cache, Concurrent requests).
       A page counts as in recovery from its first failing codeword, or for
       a soft policy from the fetch of its descriptor, until its last record
       is written and its last read answered
     - ``top_recovery_mix_tables``
     - ``cov_contexts_full``
   * - The same traffic with the completion ring halted twice by a record
       write error while pages recover, and hard jobs whose responses are
       held (Recovery, Service bound, Errors)
     - ``top_recovery_mix_ring``
     - ``cov_contexts_full``

Soft decoding
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - Soft policies ``soft1`` to ``soft3`` (First reads, Soft decoding)
     - ``top_soft_mask``, ``top_soft_luts``, ``top_soft3_stats``
     - ``cov_policy_soft1``, ``cov_policy_soft2``, ``cov_policy_soft3``
   * - Soft policies in the ``TKN_SOFT=0`` build (Builds and parameters)
     - ``top_soft0_policies``
     - ``cov_policy_unsupported``, ``cov_flag_unsupported``
   * - Every LLR table (LLR conversion)
     - ``top_soft_luts``, ``unit_sfb``
     - ``cov_llr_table_0``, ``cov_llr_table_1``, ``cov_llr_table_2``,
       ``cov_llr_table_3``, ``cov_llr_table_4``, ``cov_llr_table_5``,
       ``cov_llr_table_6``, ``cov_llr_table_7``
   * - Back-to-back soft codewords, each with another LLR table than the
       one before (among them a table with every sign inverted), one table
       read per conversion in the cycle after its start naming its job's
       table, and bits, iterations and corrected bits as the model's (LLR
       conversion)
     - ``top_soft_llr_switch``
     - none
   * - An LLR commit landing in each cycle from four before to four after
       the start of a conversion (the cycle in which ``tkn_sfb`` accepts
       the request), alternating between the reset table and its
       sign-inverted copy. The model decodes with the new table exactly when
       the commit landed in the start cycle or earlier, and ``tkn_reg``
       serves the job's table in the cycle after the start (LLR conversion,
       Concurrent requests)
     - ``top_soft_llr_commit_sweep``
     - none
   * - The bins are converted, or the set freed after a failed centre read,
       only once ingest holds no beat of the sequence's soft reads, also when
       a one-beat soft read waits in the skid buffer behind a hard codeword
       that waits for its slot (Soft decoding)
     - ``top_soft_skid_slot_wait``, ``top_soft_stream_error``, ``unit_rrs``,
       ``unit_ing``
     - none
   * - Bins and the malformed-read rule (Bins)
     - ``unit_sfb``, ``top_soft_read_fail``, ``top_soft_stream_error``
     - ``cov_fail_soft_read``
   * - Layered min-sum with early stop, 20 iterations at most (Layered
       min-sum)
     - ``unit_lsd``, ``top_soft_last_iteration``, ``top_recovery_soft``
     - ``cov_lsd_early_stop``, ``cov_lsd_fail``
   * - The check after iteration 20 decides success, or failure, for a
       decode whose flags are not all set (Layered min-sum)
     - ``unit_lsd``, ``top_soft_check_pass``, ``top_soft_working_set_busy``
     - ``cov_lsd_check_success``, ``cov_lsd_check_failure``
   * - Every decode ends as the model's does, with all flags set or at the
       check after iteration 20 (Layered min-sum)
     - ``unit_lsd``, every top-level test with a soft decode
     - ``cov_lsd_early_stop``, ``cov_lsd_check_success``
   * - Read-after-write hazard stall and full message FIFO (Layered
       min-sum)
     - ``unit_lsd`` (reversed edge order)
     - ``cov_lsd_hazard_stall``, ``cov_lsd_full_stall``
   * - Check minima alone at the first or the last edge of a row, and ties
       of the two smallest magnitudes at both ends, in decodes of several
       iterations that end with the model's bits, iteration count and
       corrected bits. Each codeword is kept only if a slip of one edge at
       the row ends (the minimum's position, the row's first or last edge
       left out, the first edge's sign) would change its decisions or
       iteration count in the model's arithmetic (Layered min-sum)
     - ``top_soft_edge_minimum``, ``top_soft_edge_back_to_back``,
       ``top_soft_edge_reset_decode``
     - none
   * - Soft codewords queued for the working set, with error-free codewords
       that end on the flags in iteration 1 between longer decodes (Layered
       min-sum, Soft decoding)
     - ``top_soft_edge_back_to_back``
     - ``cov_lsd_early_stop``, ``cov_cbm_sws_regrant``
   * - Reset in the middle of a soft iteration, followed at once by soft
       codewords that decode as the model's (Layered min-sum, Clock and
       reset)
     - ``top_soft_edge_reset_decode``, ``top_soft_reset_phases``
     - ``cov_reset_soft_decode``
   * - A hard offer of ``tkn_cbm`` held while the soft decoder finishes
       (Layered min-sum, CRC check and output)
     - ``unit_cbm`` (``soft_behind_offer``), ``top_soft_hard_traffic``,
       ``top_soft_working_set_busy``
     - ``cov_cbm_hard_held_soft_done``
   * - Codewords of two soft pages wait for the working set and take it in
       request order, after a recovered codeword, a CRC mismatch, a failed
       decode and a failed centre read (Soft decoding)
     - ``top_soft_working_set_busy``, ``top_soft_mask``
     - ``cov_cbm_sws_regrant``
   * - Bin spill and read-back, and their error responses (Bin spill)
     - ``top_soft_spill_backpressure``, ``top_soft3_stats``, ``unit_sfb``
     - ``cov_axi_spill_error``, ``cov_axi_readback_error``,
       ``cov_flag_stats_missing``

Tracking cache
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - Flush, aging and retry-table commit sweeps (Tracking cache)
     - ``top_rlt_sweeps``, ``top_recovery_commit``, ``unit_rlt``
     - ``cov_rlt_flush``, ``cov_rlt_age_now``, ``cov_rlt_commit_sweep``,
       ``cov_rlt_sweep_request_busy``
   * - Lookups and updates held by a sweep or a pending update (Tracking
       cache)
     - ``unit_rlt``, ``top_rlt_sweeps``
     - ``cov_rlt_lookup_held``, ``cov_rlt_update_held``
   * - A lookup and an update of one written entry in one cycle return the
       old entry (Tracking cache)
     - ``top_rlt_sweeps``, ``unit_rlt``
     - none
   * - ``TKN_RLT=0`` skips the tracking read (Builds and parameters)
     - ``top_rlt0_smoke``, ``top_rlt0_ladder``, ``top_rlt0_regs``
     - none

Write jobs
----------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - Program request, encoding and the scrambled stream (Write jobs)
     - ``top_write_page``, ``top_write_mixed``, ``unit_enc``
     - none
   * - Misframed host sectors, short and long (Write jobs)
     - ``top_enc_framing``, ``unit_enc``
     - ``cov_enc_short_sector``, ``cov_enc_long_sector``,
       ``cov_irq_host_error``
   * - Program FAIL (Write jobs)
     - ``top_write_fail``
     - ``cov_fail_program``
   * - Backpressure on the host and channel write streams (Write jobs)
     - ``top_write_backpressure``
     - ``cov_enc_host_wait``, ``cov_enc_channel_wait``

Errors, registers and interrupts
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (section)
     - Tests
     - Cover points
   * - Error response on each kind of AXI access (Errors)
     - ``top_axi_errors``, ``top_soft_spill_backpressure``,
       ``unit_reg`` (``fetch_err``, ``cq_err``, ``sfb``)
     - ``cov_axi_fetch_error``, ``cov_axi_record_error``,
       ``cov_axi_reread_error``, ``cov_axi_data_error``,
       ``cov_axi_spill_error``, ``cov_axi_readback_error``
   * - Job ring and completion ring halt and resume (Errors)
     - ``top_axi_errors``, ``unit_reg`` (``fetch_err``, ``cq_err``,
       ``cq_halt``)
     - ``cov_job_ring_halted``, ``cov_cpl_ring_halted``
   * - No record write address raised after the edge that takes a failing
       record response, with every AXI ready and response at random, and
       every record written once after ``CTRL.CQ_RESUME`` (Errors)
     - ``top_admit_record_halt``, ``top_soft0_admit_record_halt``,
       ``unit_reg`` (``cq_err_burst``)
     - ``cov_job_ring_halted``, ``cov_cpl_ring_halted``
   * - Unmapped APB access (Errors)
     - ``top_clean_page``, ``unit_reg`` (``regs``)
     - ``cov_apb_error``
   * - Every unmapped word of the 4 KiB space written with ones and read,
       with no register changed, no sweep or commit started and address
       bits 1:0 and ``pprot`` ignored. Writes to read-only registers and
       writes with every strobe low change nothing (Ports, Register map,
       Errors)
     - ``top_regs_unmapped``
     - ``cov_apb_error``
   * - ``irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` as bits are set, masked
       and cleared, and a W1C clears only the bits written as 1 in written
       bytes (Interrupts)
     - ``top_irq_rules``
     - none
   * - A W1C of ``CQ_POST`` in the cycle of a ``CQ_TAIL`` advance leaves it
       set, and a counter read in the cycle after ``STATS_CLEAR`` is 0
       while records are published (Concurrent requests)
     - ``top_clear_races``
     - none
   * - Every counter of ``tkn_out``, bin counter of ``tkn_sfb`` and
       learned set read back to back with ``PSEL`` held high, with exactly
       two wait states, ``PRDATA`` and ``PSLVERR`` 0 in them and the model's
       value, then in a random order interleaved with registers of
       ``tkn_reg`` read with no wait state. A write to each remote range
       takes the same two wait states and changes nothing. Without the soft
       decoder the bin counters read 0 with the same two wait states. In
       each of the three builds (Register map)
     - ``top_apb_remote``, ``top_soft0_apb_remote``,
       ``top_rlt0_apb_remote``
     - none
   * - Register map, table shadows and statistics (Register map)
     - ``top_stats``, ``top_stats_publish``, ``top_soft3_stats``,
       ``top_soft0_regs``, ``top_rlt0_regs``, ``unit_reg`` (``regs``,
       ``soft_regs``)
     - none
   * - Concurrent requests on one register, ring or table (Concurrent
       requests)
     - ``top_recovery_commit``, ``top_soft_settings``, ``top_step_settings``,
       ``top_rlt_sweeps``, ``unit_reg`` (``random``)
     - ``cov_rlt_sweep_request_busy``

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Tests
     - Cover points
   * - Throughput with ``tready`` never dropping
     - ``top_throughput``
     - none
   * - At most 700 cycles per soft iteration
     - ``top_soft_luts``, ``top_soft_last_iteration``,
       ``top_soft_hard_traffic``, ``top_recovery_soft``,
       ``top_soft_edge_minimum``, ``top_soft_edge_back_to_back``,
       ``top_soft_edge_reset_decode``
     - none
   * - Random traffic with backpressure everywhere
     - ``top_random``, ``top_recovery_random``, ``top_axi_backpressure``
     - ``cov_tags_full``
