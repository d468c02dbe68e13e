Mutation testing
================

A mutant is a deliberate test bug: one RTL line changed by one fault, applied
to a copy of the sources and run against the unit test that should catch it.
The mutants live in one table, ``dv/mutants/mutants.tsv``. The design itself
is never changed, and no build option switches a mutant on.

The table holds 30 rows across the units, half in control logic and half in
data paths. A unit's rows are drawn once, when its own unit tests first pass,
and a later draw only adds rows. A row leaves the table only when it does
not build or its line is gone from the RTL.

Drawing rows
------------

``tools/mutants.py draw UNIT`` draws a unit's share. You can list the lines
it chooses from with ``tools/mutants.py candidates UNIT``.

The candidate lines are the single-line statements of the unit's file list:
a continuous or procedural assignment (also after a case label) and an
``if`` condition. Comments, declarations, constant function bodies, the
``if (!rst_n)`` lines, generate conditions, loop headers and assignments to
``*_unused`` nets are left out. A line under ``ifdef TKN_SYNTH`` is a
candidate only in ``rtl/common``, where the synthesis view of the RAM
wrappers has its own test.

A line is in control logic when it is a condition, or when it assigns a
one-bit signal, a counter (the signal is added to or taken from itself) or a
signal whose name marks control state (a state, count, pointer, owner,
slot, valid, ready or similar). Every other line is in the data path.

GNU ``shuf -n`` picks the rows of each unit and class from the sorted
candidate list. Its random source is a SHA-256 stream of the seed in
``dv/mutants/seed``, the unit and the class, so a draw repeats exactly on
the same sources. The fault of a row is then drawn by ``shuf`` among the
operators that apply to its line, in this fixed order:

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``invert_condition``
     - An ``if`` condition or a one-bit right-hand side is negated
   * - ``swap_and_or``
     - The first ``&&`` becomes ``||`` or the reverse
   * - ``eq_ne``
     - The first ``==`` becomes ``!=`` or the reverse
   * - ``relational``
     - The first ``<``, ``<=``, ``>`` or ``>=`` takes or loses its equality
   * - ``increment``
     - The first ``+ 1`` becomes ``- 1`` or the reverse
   * - ``reset_value_flip``
     - A reset value ``1'b0``, ``1'b1`` or ``'d0`` is flipped
   * - ``swap_mux_arms``
     - The arms of a top-level ``?:`` are swapped
   * - ``invert_value``
     - A multi-bit right-hand side is inverted bit by bit

When the RTL changes, ``make mutants-check`` (``tools/mutants.py check``)
lists every row whose old text is neither on its line nor exactly once
elsewhere in its file, and fails if there is one. ``tools/mutants.py check
--prune`` removes those rows, and ``tools/mutants.py redraw UNIT`` then draws
the unit's missing rows of each class from its candidate lines that are not
yet in the table. The ``shuf`` label of a redraw carries the id of its first
new row, so each redraw makes its own choice and repeats on the same sources.
The table is committed after a draw and before its rows run.

Rows M01 to M15 were drawn by an earlier version of the script, whose
candidate rules and operator list were longer. Their text is in the table,
so they run unchanged.

Selects and replication counts are never changed, so a mutant keeps the
widths of its line.

Shares
------

The shares follow the expected size of each unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Control
     - Data
     - Rows
   * - ``tkn_reg``
     - 2
     - 2
     - M10 to M13
   * - ``tkn_ing``
     - 1
     - 1
     - M03, M04
   * - ``tkn_cbm``
     - 1
     - 1
     - M05, M06
   * - ``tkn_bfd``
     - 1
     - 2
     - M07 to M09
   * - ``tkn_out``
     - 1
     - 1
     - M14, M15
   * - ``rtl/common``
     - 1
     - 1
     - M01, M02
   * - ``tkn_rrs``
     - 2
     - 1
     - M35, M36, M38 (M32, M33 and M34 left the table)
   * - ``tkn_sfb``
     - 1
     - 1
     - M20, M21
   * - ``tkn_lsd``
     - 2
     - 1
     - M22 to M24
   * - ``tkn_cnu``
     - 1
     - 2
     - M25 to M27
   * - ``tkn_rlt``
     - 1
     - 1
     - M18, M37 (M19 left the table)
   * - ``tkn_enc``
     - 1
     - 1
     - M16, M31 (M17 left the table)

Table columns
-------------

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - Row name, M01 upwards
   * - ``unit``
     - Unit folder under ``rtl/``, or ``common``
   * - ``file``, ``line``
     - The mutated line as drawn
   * - ``class``
     - ``control`` or ``data``
   * - ``operator``
     - One of the operators above
   * - ``old``, ``new``
     - The line before and after, without its indentation
   * - ``test``
     - The make target that must catch the mutant

The test is the unit test of the row's unit (``test-unit_<unit>``), and
for ``tkn_lsd`` and ``tkn_cnu`` the first build of the layered decoder's
unit test (``test-unit_lsd-rtl``). For
``rtl/common`` it is the part of ``test-unit_common`` that exercises the
file, for example ``test-unit_common-fifo``.

Running the mutants
-------------------

``make mutants`` runs every row whose unit is listed in ``MUTANT_UNITS`` in
``tools/mutants.mk``. For each row it copies ``Makefile``, ``rtl/``, ``dv/``
and ``sw/`` into ``build/mutants/<id>/``, applies the change to the copy and
runs the row's test there. When the line has moved, the change is applied
where its old text now stands, once only. The run of a row stops at the
first failing check that its test prints. The outcomes are:

* killed: the test reports a failing check, an assertion, a mismatch against
  the model or the testbench's cycle watchdog;
* survived: the test passes;
* equivalent: the test passes and the row is proved equivalent (see below);
* not run: the copy does not build, the line is gone or the row reached the
  wall-clock limit (``MUTANT_TIMEOUT``, 900 s).

The target ends with ``N passed, N failed``, where a passed row is killed or
proved equivalent. A survivor or a row that was not run fails it, and a
waived survivor counts in neither number. Rows run ``MUTANT_JOBS`` at a time
(2 by default). The log of a row is ``build/mutants/<id>/mutant.log``.

In ``make ci`` every row is a target of its own, ``mutant-<id>``, which runs
beside the tests and starts once the unit test that holds the row's test has
passed. A waived row that survives fails its target, which is then reported
as known. Every copy builds against the compiler cache of the tree, with
paths taken relative to the copy, and the unit testbenches compile each
generated C++ file on its own. A row therefore compiles again only the files
that its change touches and takes the rest from the build of its unit test.

Equivalence proofs
------------------

A surviving row that cannot be killed is checked in a miter, as mcy does.
The proof instantiates the mutated module and the
original side by side on the same inputs. Both start with equal registers
and are reset in the first cycle. SymbiYosys then proves with ``abc pdr``
that every output, and every register apart from the mutated one, stays
equal in both, while k-induction with ``smtbmc`` looks for a counterexample.
An output that its consumer reads only under a valid is compared only while
that valid is high (an entry ``ID:OUTPUT=VALID`` in ``MUTANT_EQUIVALENT``).
Where one engine is known to finish, the entry names it (``%pdr`` or
``%induction``) and only that one runs. eqy cannot do this job,
because it compares matched registers cycle by cycle, and a flipped reset
value always differs in the first cycle.

Where the miter of a unit is too large for a run, the row names a
SymbiYosys task instead (an entry ``ID:@TASK``). The task proves properties
of the original design from which the equivalence follows, and the argument
is given for the row under Survivors below. The miter itself is then proved
apart with ``make mutant-miter-<id>``, whose entry in ``tools/mutants.mk``
may add invariants files (``+FILE``), assertions over ``u_gold`` and
``u_gate`` that are proved together with the miter and make its induction
close.

``MUTANT_EQUIVALENT`` in ``tools/mutants.mk`` names the rows that are proved
equivalent. When such a row survives its test, ``make mutants`` runs its
proof as well, and the row passes only if the proof passes.

Results
-------

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Operator
     - Result
   * - M01
     - ``rtl/common``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_common-rst_sync``
   * - M02
     - ``rtl/common``
     - data
     - ``invert_value``
     - Killed by ``test-unit_common-ram_synth`` (macro model assertion)
   * - M03
     - ``tkn_ing``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_ing``
   * - M04
     - ``tkn_ing``
     - data
     - ``reset_value_flip``
     - Survived, proved equivalent by the finished-job properties of ``tkn_ing``
   * - M05
     - ``tkn_cbm``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_cbm`` (``a_wait_owned``)
   * - M06
     - ``tkn_cbm``
     - data
     - ``invert_value``
     - Killed by ``test-unit_cbm``
   * - M07
     - ``tkn_bfd``
     - control
     - ``reset_value_flip``
     - Survived, proved equivalent by the row-read properties of ``tkn_bfd``
   * - M08
     - ``tkn_bfd``
     - data
     - ``invert_value``
     - Killed by ``test-unit_bfd`` (model mismatch)
   * - M09
     - ``tkn_bfd``
     - data
     - ``invert_value``
     - Killed by ``test-unit_bfd`` (model mismatch)
   * - M10
     - ``tkn_reg``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_reg``
   * - M11
     - ``tkn_reg``
     - control
     - ``reset_value_flip``
     - Survived, proved equivalent
   * - M12
     - ``tkn_reg``
     - data
     - ``invert_value``
     - Killed by ``test-unit_reg``
   * - M13
     - ``tkn_reg``
     - data
     - ``reset_value_flip``
     - Survived, proved equivalent
   * - M14
     - ``tkn_out``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_out`` (``a_write_after_desc``)
   * - M15
     - ``tkn_out``
     - data
     - ``invert_value``
     - Killed by ``test-unit_out``
   * - M16
     - ``tkn_enc``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_enc`` (cycle watchdog)
   * - M17
     - ``tkn_enc``
     - data
     - ``invert_value``
     - Left the table: its line went with the encoder's parity register
   * - M18
     - ``tkn_rlt``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_rlt``
   * - M19
     - ``tkn_rlt``
     - data
     - ``invert_value``
     - Left the table: its line went when the cache's readies were taken
       from flops alone
   * - M20
     - ``tkn_sfb``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_sfb`` (spill never completed)
   * - M21
     - ``tkn_sfb``
     - data
     - ``invert_value``
     - Killed by ``test-unit_sfb`` (model mismatch)
   * - M22
     - ``tkn_lsd``
     - control
     - ``swap_and_or``
     - Killed by ``test-unit_lsd-rtl`` (``a_released_bound``)
   * - M23
     - ``tkn_lsd``
     - control
     - ``invert_value``
     - Killed by ``test-unit_lsd-rtl`` (RAM checker, write out of range)
   * - M24
     - ``tkn_lsd``
     - data
     - ``invert_value``
     - Killed by ``test-unit_lsd-rtl`` (model mismatch)
   * - M25
     - ``tkn_cnu``
     - control
     - ``relational``
     - Survived, waived (see below)
   * - M26
     - ``tkn_cnu``
     - data
     - ``invert_value``
     - Killed by ``test-unit_lsd-rtl`` (``a_row_data_ordered``)
   * - M27
     - ``tkn_cnu``
     - data
     - ``invert_value``
     - Killed by ``test-unit_lsd-rtl`` (model mismatch)
   * - M31
     - ``tkn_enc``
     - data
     - ``invert_value``
     - Killed by ``test-unit_enc`` (model mismatch); drawn to replace M17
   * - M32
     - ``tkn_rrs``
     - control
     - ``invert_value``
     - Left the table: its line went when the recovery contexts became one
       engine over a context table
   * - M33
     - ``tkn_rrs``
     - control
     - ``invert_condition``
     - Left the table: its line went when the batch queue's admission took
       the fill count of the response port
   * - M34
     - ``tkn_rrs``
     - data
     - ``invert_value``
     - Left the table with M32
   * - M35
     - ``tkn_rrs``
     - control
     - ``invert_value``
     - Killed by ``test-unit_rrs`` (``a_req_fields``); drawn to replace M32
   * - M36
     - ``tkn_rrs``
     - data
     - ``swap_mux_arms``
     - Killed by ``test-unit_rrs`` (record check); drawn to replace M34
   * - M37
     - ``tkn_rlt``
     - data
     - ``invert_value``
     - Killed by ``test-unit_rlt`` (``a_full_sweeps``); drawn to replace M19
   * - M38
     - ``tkn_rrs``
     - control
     - ``invert_condition``
     - Killed by ``test-unit_rrs`` (cycle watchdog); drawn to replace M33

``make mutants`` runs all 30 rows. Twenty-five are killed by their unit
tests. M04, M07, M11 and M13 survive their tests, and ``make mutants``
proves them equivalent (``MUTANT_EQUIVALENT`` in ``tools/mutants.mk``), M11
and M13 with a SymbiYosys miter of the unit against its mutant and M04 and
M07 with properties of the original unit. M25 survives and is waived. M17
left the table when the encoder's parity register was removed, and M31 was
drawn for ``tkn_enc`` in its place. M32 and M34 left it when the recovery
contexts of ``tkn_rrs`` became one engine over a context table, and
``tools/mutants.py redraw rrs`` drew M35 and M36 in their place. M19 left it when the readies of ``tkn_rlt`` were taken from
flops alone, and ``tools/mutants.py redraw rlt`` drew M37. M33 left it when
the admission of the batch queue of ``tkn_rrs`` took the fill count of the
response port, and ``tools/mutants.py redraw rrs`` drew M38.

Survivors
---------

- M04 flips the reset value of ``ing_fin_job_q`` in ``tkn_ing``, the job of
  the finished hard codeword. The register is loaded at the end of every
  good hard codeword, in the same cycle as ``ing_fin_q``, and its only
  reader is the output ``ing_cbm_done_job``, which ``tkn_cbm`` reads only
  under ``ing_cbm_done_valid``. Both versions therefore differ only until
  the first codeword end after reset, when no done can be valid.
  ``dv/unit/ing/tkn_ing_fin_prop.sby`` checks with Yosys that no logic of
  the unit reads ``ing_fin_job_q``, then proves by k-induction (depth 2,
  about 2 s) that ``ing_cbm_done_valid`` is high only after a codeword end
  has loaded the register since the last reset, and that the done then
  carries that end's job. ``make mutants`` runs this proof. The checker of
  ``tkn_ing`` asserts the same order in simulation (``a_done_once``).
  Proved equivalent.

  The whole-unit miter proves the same without the argument above, and runs
  apart from ``make mutants`` (``make mutant-miter-M04``). Every output and
  register is compared, ``ing_cbm_done_job`` only under
  ``ing_cbm_done_valid`` and ``ing_fin_job_q`` only under ``ing_fin_q``.
  The two entries of the skid buffer form a memory, which the miter neither
  assumes equal at the start nor compares, and a beat can wait in an entry
  behind a slot request for any number of cycles, so k-induction alone
  cannot rule out an entry that differs. Without a bound on the entries
  k-induction stayed undecided at the 900 s limit and ``abc pdr`` had not
  finished after 7 minutes. The invariants in
  ``dv/unit/ing/tkn_ing_m04_miter.svh`` bound the fill count, tie the write
  pointer to the read pointer and the count, and compare the entries that
  hold a beat. With them k-induction with ``smtbmc bitwuzla`` at depth 2
  passed in two runs, in 554 s and 479 s (8 to 9 CPU minutes).
- M11 and M13 flip reset values of descriptor-fetch registers of
  ``tkn_reg`` that are written before they are read. Proved equivalent.
- M25 makes a check lane's minimum search take the last of equal smallest
  magnitudes instead of the first, so the stored index differs on a tie.
  With a tie the two scaled minima are equal, so every message rebuilt from
  the row data is the same, and no APP value, decision or iteration count
  can change. No test can see it at the decoder's ports. No proof was run
  (the lanes sit inside the whole decoder), so the row is waived
  (``MUTANT_WAIVED``).
- M07 flips the reset value of ``bfd_sel_s3``, the row selects of the
  syndrome loop. Both versions load the register from ``bfd_sel_s2`` at the
  first clock edge after reset, so they differ only during reset and in the
  cycle that follows it. In those cycles the vote controls of the loop
  (``bfd_need_same_s3``, ``bfd_need_diff_s3``, ``bfd_sweep_s3`` and
  ``bfd_fold_s3``) still hold their reset value of zero. No bit flips and the
  decision column passes unchanged, and the count code, which
  ``tkn_bfd_count`` reads only under a flip, is masked. The mutant can
  therefore differ only in the syndrome rows that the all-ones select
  writes. ``dv/unit/bfd/tkn_bfd_rows_prop.sby`` proves by k-induction (depth
  4, about 10 s) that the decoder selects a row only after a start has
  loaded or cleared it since the last reset, so those rows are overwritten
  before anything reads them. ``make mutants`` runs this proof. Proved
  equivalent.

  The whole-decoder miter proves the same without the argument above, and
  runs apart from ``make mutants`` because it takes about 12 CPU minutes
  (``make mutant-miter-M07``). Every output and register is compared except
  the selects, the syndrome rows and the count code. The rows are compared
  once a start has loaded them, the selects while the decoder is busy and
  the count code where a flip lets it through. The invariants in
  ``dv/unit/bfd/tkn_bfd_m07_miter.svh`` are proved with them, and
  k-induction with ``smtbmc bitwuzla`` at depth 2 passes. Without those
  invariants neither PDR nor k-induction finished within 30 minutes.
