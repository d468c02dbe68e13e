# Takin-ECC

Takin-ECC is a TLC NAND read-path ECC and read-recovery subsystem in
Verilog-2005. It corrects 18,560-bit codewords of a rate-0.897 quasi-cyclic
LDPC code (15 x 145 circulants of 128, a 2,048-byte sector and 32 bytes of
metadata each, eight to a 16 KiB page) for a mass-memory controller on IHP
SG13G2 at 80 MHz. Firmware posts 32-byte descriptors to a job ring and reads
16-byte completion records from a completion ring.

Every unit of the architecture is in the RTL and wired at the top level:
registers and rings, the request port and the recovery ladder, ingest, the
four-slot buffer manager, the bit-flipping decoder, the soft-information
builder, the layered min-sum decoder with its check lanes, the tracking
cache, the output unit and the write-path encoder. Where a unit still
departs from the specification, the known issues below say so.

## Design

The drawing shows the instances of `tkn_top` (`rtl/top/tkn_top.v`) and
the main paths between them. Ingest and the bit-flipping decoder sit inside
`tkn_hdp`, and the check-node lanes inside `tkn_lsd`. The soft units are
present only in the default and `TKN_RLT=0` builds, and the tracking cache
only in the default and `TKN_SOFT=0` builds.

```
        APB4, irq                                   64-bit AXI4 master
            ▲                                               ▲
            ▼                                               ▼
  ┌─────────────────────────────────────────────────────────────────────────┐
  │ tkn_reg: registers, rings, tables, AXI master                           │
  └───┬─────────┬───┬───────────────────────────────────────────┬───────┬───┘
      │ flush,  │   ▲                                           ▲       ▲ bin
      ▼ aging   ▼   │ jobs, tables, records                     │ data  │ spill
   tkn_rlt ◄─► tkn_rrs ◄─────────── outcomes ─────────────── tkn_out    │
                │ │ │                                           ▲       │
 request port ◄─┘ │ └── write jobs ──► tkn_enc ──► 16-bit write │       │
                  │ tags                  ▲                     │       │
16-bit  ┌─────────┴── tkn_hdp ────┐  64-bit host                │       │
read ──►│ tkn_ing ──► tkn_bfd     │◄───────────────────────► tkn_cbm    │
        └───┬─────────────────────┘                             ▲       │
            │ soft reads                       soft working set │       │
            │                                                   ▼       │
            ▼                                            ┌──────┴─────┐ │
         tkn_sfb ◄── bins and LLRs in the APP memory ──► │ tkn_lsd    │ │
            │                                            │  tkn_cnu   │ │
            │                                            └────────────┘ │
            └───────────────────────────────────────────────────────────┘

 rst_n ──► tkn_rst_sync ──► synchronized reset of every unit
```

A few links are left out of the drawing. The sequencer asks `tkn_cbm` for
the soft working set, starts the LLR conversion in `tkn_sfb` and takes the
corrected-bit count of its read-back, and `tkn_sfb` tells `tkn_cbm` when
conversion and read-back end. `tkn_enc` reports the end of every write job
to the sequencer. `tkn_reg` gives ingest the row of each job for the
descrambler seed, passes each threshold write to the decoder's own copy,
serves retry entries to the sequencer and LLR tables to `tkn_sfb` through
registered read ports, and reads the statistics counters of `tkn_out`, the
bin counters of `tkn_sfb` and the learned sets of the sequencer with APB
wait states. Ingest tells the sequencer when each soft read starts and
ends, and from a flop while it may still hold a beat of one.

## Features of this release

- APB4 registers with the full register map, interrupt, drain and halt/resume
  of both rings; descriptor fetch and admission with completion-entry
  reservation; a descriptor that needs more records than the completion
  ring can hold halts the job ring as a fetch error does; 32 jobs in
  flight; record writes in any order with `CQ_TAIL` published in job order,
  and no record write issued after a failing record response; the
  completion counters counted when `CQ_TAIL` publishes a record. `PREADY`, `PRDATA` and `PSLVERR` come from registers of `tkn_reg`
  that reset clears. Registers inside `tkn_reg` answer with no wait state,
  the counters of `tkn_out`, the bin counters of `tkn_sfb` and the learned
  sets with two, and an access that spans a reset of the block completes
  after it.
- Registered block boundaries: every output of a layout block comes from a
  flop or a macro's registered output (checked by `make elab-blocks`). The
  job table is read one cycle after its id, the AXI client readies come
  from two-entry skid buffers, and the retry, LLR and threshold tables and
  the learned sets cross no block boundary as flat buses but through narrow
  registered ports.
- Ingest of the 16-bit stream at one beat per cycle with descrambling, raw
  ones count, erased detection and the on-the-fly syndrome; soft reads go to
  the soft-information builder and never take a hard slot. `s_rd_tready`
  comes from a flop through a two-entry skid buffer. Ingest asks for a hard
  slot from a flop once the registered tag lookup gives a codeword's kind,
  and `tkn_cbm` grants it from a flop within the first column block, so no
  slot is granted ahead of a request.
- Buffer manager with four hard slots and one soft working set, each with
  exactly one owner at a time as it passes among ingest, the decoders, the
  soft-information builder and output. Later codewords pass one that is in
  recovery. Output takes a decoded working set ahead of queued hard
  codewords and keeps only a hard offer already made, so hard traffic never
  starves recovery. Ingest's column writes and codeword done pass one flop
  stage inside `tkn_cbm` before the slot macros, so a slot changes owner
  only after its last column is written.
- Column-serial gradient bit-flipping decoder, 128 bits per cycle, at most
  8 iterations of 145 cycles with no bubble between them, the decoder start
  registered inside the unit. The unit test bounds every decode at 145
  cycles per pass plus 32. Ingest and the decoder sit in one hierarchy
  module, `tkn_hdp`, so that the 1,920-bit syndrome bus stays inside one
  layout block.
- Soft decoding: centre read and up to three delta pairs merged into 3-bit
  bins with a staging bit and the malformed-read rule, conversion through
  the job's LLR table (one of eight), the bin spill and read-back over AXI
  with per-bin counts of bits and of bits the decoder flipped, and a layered
  min-sum decoder (7-bit APP memory, two 128-lane rotators, V2C FIFO, hazard
  scoreboard, exact early stop, at most 20 iterations, then a read-only
  check pass) that matches the bit-exact model on every codeword tested,
  decodes decided by the check pass included. Its 128 check-node lanes keep
  min1, min2, index and sign per row, scale by 0.75 and store the messages
  compressed in sign-magnitude, one sign per edge.
- Recovery ladder for policy `auto` with 8 pages in flight, kept as entries
  of one context table of flops and served by one pipelined sequencing
  engine. An `auto` page runs its first step without a context, in one of
  24 first-step entries, and takes a context only when a codeword has
  failed it, so a first read never waits for a recovery to end; a
  soft-policy job waits for its context in its own queue. The ladder:
  tracking read, retry walk that keeps room for valley search,
  valley search one level at a time from the pilot's best read (ended at
  once if the pilot succeeds), then soft decoding centred on the valley
  result or each codeword's best read; every read keeps the full
  seven-level set that its table operation read, and each step sends a set
  it takes from an earlier read on its own page type's levels only, so no
  commit or learned-set write changes a tried set, a valley base or a soft
  centre; the full set of every retry read of a walk kept, 13 per context,
  so the walk never reads a tried set again; `RR_SPLIT` and `PAGE_LEVELS`
  taken for each hard step as they were at the response to the page's
  latest read; soft policies `soft1` to `soft3`; read caps of 1 + 16 + 7
  per codeword; every event served within the specification's bound of 64
  cycles. The sequencer reads one retry entry of the active table per
  cycle through a registered port of `tkn_reg`. A retry-table commit is held
  pending (`TABLE_COMMIT` bit 0) and taken only between two operations of
  the table unit, at most 80 cycles after its write, so no scan straddles
  or restarts, and a request carries the offsets its scan compared. The unit
  test of `tkn_rrs` writes a commit in every cycle of a scan.
- Tracking cache of 1,024 entries with aging, flush and commit sweeps, and
  one pending update per recovery context, dropped when a commit or a flush
  of its die came after its read. Its readies, like those of the sequencer's
  response port and outcome register, depend on flops alone, with no input
  in their logic.
- Output unit: CRC-32 over data and metadata, sector and metadata writes over
  AXI only for a zero syndrome with a matching CRC, so neither uncorrectable
  nor erased data is ever written, and the statistics counters.
- Write path: host sectors with CRC insertion and misframe handling,
  dual-diagonal encoding, scrambled 16-bit channel stream with no idle cycle
  between the codewords of a page.
- `TKN_SOFT=0` removes `tkn_sfb`, `tkn_lsd` and `tkn_cnu` with their RAM;
  `TKN_RLT=0` removes `tkn_rlt`. Each build has top-level tests of its own.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, with `rtl/tkn.f` listing the design and one `.f` per unit |
| `rtl/include/` | `tkn_defs.vh` (widths, fields, registers) and the generated `tkn_code.vh` |
| `dv/model/` | C reference model (code, encoder, bit flipping, bit-exact layered min-sum, soft builder, float decoders, TLC cell model, recovery policy), called over DPI |
| `dv/tb/` | top-level testbench and tests |
| `dv/unit/` | unit testbenches |
| `dv/checkers/` | bound SystemVerilog checkers |
| `dv/murphi/` | Murphi models of slot ownership, the soft working set and the buffer manager's cycle |
| `dv/formal/` | SymbiYosys proofs of FIFO, reset, buffer-manager, request-port, completion-arbiter, tracking-cache, `CQ_TAIL` publication and recovery-engine invariants |
| `dv/gate/` | gate-level reset testbench for Icarus, the netlist wrapper and the Yosys script that turns a netlist into Liberty functions for Verilator |
| `dv/mutants/` | mutant table |
| `dv/coverage/` | coverage configuration, the coverage report's make fragment and the exclusion list |
| `doc/` | `interface.rst` (specification), `architecture.rst`, `design_review.rst`, `model_check.rst`, `mutants.rst`, `test_plan.rst` |
| `sw/tkn_regs.h` | register header for software |
| `syn/` | elaboration checks, synthesis and layout scripts |
| `tools/` | code generator, test runner, mutant script |

## Running

The test command is `make ci`. It runs lint, elab, the unit, model and
top-level tests of the three builds, the coverage report, the proofs listed
in `FORMAL_TARGETS` and the mutant rows of the units whose own tests pass,
all in one list of targets side by side: each top-level test starts once its
configuration is built, each mutant row once the unit test that holds it has
passed, and the coverage report once every test whose data it merges has
ended. `.ci/run` installs what it needs, calls `make ci` with the `RUN_JOBS`
you give it or else the core count, and ends with the line
`N passed, N failed`. Each target's result line gives its wall and CPU
seconds.

Every simulator build counts line, branch and user coverage, and every test
run leaves its own coverage data file, so the coverage report reads the data
of the test runs and the suite runs once. `doc/test_plan.rst` lists the
tests and cover points of each feature of the specification.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, `TKN_SOFT=0`, `TKN_RLT=0` and macro-tiled views |
| `make elab` | Yosys reads each build and fails on any latch, combinational loop, undriven or multiply driven net; then lists the paths from an input to an output in every layout block (`make elab-blocks`) and fails on any that passes through logic; a plain wire is listed and allowed |
| `make test` | unit tests, model self-tests, a short accuracy run and the top-level tests of the three builds |
| `make coverage` | the tests, then line and branch coverage of the RTL per unit and the test plan's cover points, merged from the tests' data files; fails under 90% of lines or branches, on a cover point never hit and on a missing data file |
| `make mutants` | the mutant table's rows of the units whose tests pass |
| `make accuracy` | the RBER where float scaled min-sum fails 1% of 20,000 codewords, and the fixed-point failures there |
| `make soft-latency` | the worst cycles per soft iteration seen in the top-level soft tests |
| `make bf-rate` | bit-flipping success rate of the model at RBER 1e-3 |
| `make model` | Murphi models (Debian package `rumur`), outside CI |
| `make formal` | the SymbiYosys proofs, one target each (`make formal-cbm` and so on) |
| `make synth`, `make synth-soft0` | Yosys, OpenROAD's hold repair and OpenSTA on IHP SG13G2 at 80 MHz, slow and fast corners, outside CI; `make synth-soft0` fails on the area share (known issues) |
| `make gate-reset` | reset from unknown state of the synthesized default and `TKN_SOFT=0` netlists in Icarus, outside CI |
| `make gate-top` | `top_corrected_page` and `top_clean_page` of the top-level testbench on the synthesized default netlist in Verilator, outside CI |
| `make pnr` | OpenROAD flow on every layout block of the default build, outside CI |
| `make pnr-report` | the layout table again, from the runs already made |
| `make mutant-miter-M07` | whole-decoder miter of mutant M07, outside CI |
| `make mutant-miter-M04` | whole-unit miter of mutant M04 against `tkn_ing`, outside CI |

A test listed in `KNOWN_FAILING` in the Makefile still runs in every
`make test`, is reported as `KNOWN` and counts in neither number of the
closing line; each one is in the known issues below with its reason. Its
run ends on the failure and leaves no coverage data, so the coverage
report neither waits for it nor merges it. The
tools used are Verilator 5, slang, Yosys, SymbiYosys, OpenSTA, OpenROAD and
Icarus Verilog, with Debian's `zlib1g-dev` for the model's CRC and `rumur`
for `make model`.

## Measured results

Every figure names the make target that printed it and the tree it ran on.
"This tree" is the tree of this release, with the registered block
boundaries; "the previous tree" is the previous release's final tree, whose
figures were not measured again. Timing before placement has no wire
parasitics, so it is optimistic.

| Result | Value | Target | Make target |
|---|---|---|---|
| Throughput, 64 pages (512 codewords) from the cell model, output always ready | cell model target 1.077e-3, realized RBER 1.026e-3; `s_rd_tready` never dropped; 512 of 512 (100%) finished in `tkn_bfd` | never drops at RBER 1e-3; at least 99.5% | `make test-top_throughput`, the previous tree (ingest, `tkn_cbm`, `tkn_bfd` and `tkn_out` unchanged since; the test passed in this tree's `.ci/run`) |
| Bit-flipping success within 8 iterations, model, BSC RBER 1e-3 | 1,996 of 2,000 (99.80%), no wrong codeword | at least 99.5% | `make bf-rate`, the previous tree (the decoder model is unchanged) |
| Soft decoding accuracy, model | at RBER 1.117e-2 (target 1.1174e-2, TLC cell model, centre at the valley, pairs at 2, 4 and 8 steps) float scaled min-sum fails 200 of 20,000 (1.000%), fixed point with the table computed from the channel (0xFBA97321) fails 342 (1.710%), with the reset table 1,909 (9.545%); float sum-product fails 98; no wrong codeword | fixed point at most 2% | `make accuracy`, the previous tree (3 jobs, beside synthesis and CI; the decoder model is unchanged) |
| Cycles per soft iteration | worst 603 (11 stall cycles), as the unit test of `tkn_lsd` and `top_soft_luts` report it | at most 700 | `make soft-latency`, the previous tree (`tkn_lsd` and `tkn_cnu` unchanged; `top_level_valley_base` of this tree also reports 603), over `top_soft_luts`, `top_soft_last_iteration`, `top_soft_hard_traffic` and `top_recovery_soft` |
| RTL against the model | final bits, iterations and corrected bits equal on every codeword of the unit and top-level tests | every codeword | `make test` |
| Read and iteration caps | no read request past 1 + 16 + 7 reads of a codeword and no decode past 8 (bit flipping) or 20 (layered) iterations, asserted by the checkers of `tkn_rrs`, `tkn_bfd` and `tkn_lsd` in every top-level test, which all passed in this tree's `.ci/run`; the most reads one codeword used is not printed, so no worst case is measured | every recovery within the read and iteration caps | `make test`, `make test-top_recovery_caps` |
| Invariants | one record per accepted codeword, published in job order, and every status equal to the model's, which reports success only with a zero syndrome and a matching CRC, checked by the scoreboard and the checkers of `tkn_reg`, `tkn_reg_cq` and `tkn_rrs` in every top-level test, which all passed in this tree's `.ci/run`; in-order `CQ_TAIL` publication is also proved (formal row below) | exactly one completion per accepted codeword, in job order; success only with a zero syndrome and a matching CRC | `make test`, `make formal-reg_cq` |
| Reset, RTL | no transfer offered or taken in reset or on the first two edges after it, asserted by the top-level checker in every top-level test; an APB access completes from the fourth edge, `PREADY` being a register of `tkn_reg`; reset in mid-traffic on every port, a transfer in the first cycle after reset and a remote register read across a reset in each build (`top_reset_traffic`, `top_reset_ports`, `top_reset_first_cycle`, `top_reset_apb`, `top_apb_remote` and the `TKN_SOFT=0` and `TKN_RLT=0` versions), which all passed in this tree's `.ci/run` | no port takes a transfer in reset; each reset alone, in mid-traffic, and an access in the first cycle after it | `make test` |
| Code structure | 15 x 145 circulants of 128, column weights, dual-diagonal parity and a girth of at least 6 checked on `rtl/include/tkn_code.vh`, passed in this tree's `.ci/run`; girth not measured here, because no run's printed girth is recorded | information columns of weight 4, dual-diagonal parity, no 4-cycles | `make code-selftest` |
| Coverage of the RTL, unit and top-level tests of the three builds | lines 99.7% (4,728 of 4,741), branches 99.4% (1,630 of 1,640), 251 lines of constant functions and unreachable state defaults excluded in `dv/coverage/exclusions.txt`; 125 test-plan cover points, every one hit | at least 90% of lines and of branches, every cover point hit | `make coverage-report` in this tree's `.ci/run` |
| Continuous integration, this tree | 224 passed, 0 failed in 1,069 s (17.8 minutes) with `RUN_JOBS=7` on 8 cores, 6,198 CPU seconds in the targets: lint 8, elaboration and input-to-output listings 14, 3 simulator builds, 140 top-level test targets, 11 unit tests, 13 proofs, 29 mutant rows and the coverage report among them; mutant row M25 is waived and no test is known failing. The gate-level top-level test ran beside it for its first minutes. No run on 2 cores was made on this tree; the previous tree took 90.3 minutes with `taskset -c 0,1` and `RUN_JOBS=2` | all pass, about half an hour on 2 cores; under 100 minutes with `taskset -c 0,1` and `RUN_JOBS=2` on an idle machine | `make ci`, by `.ci/run` |
| Mutants (30 rows) | in this tree's `.ci/run`: 25 killed, 4 proved equivalent (M04, M07, M11, M13), 1 waived (M25); M04 by a property of `tkn_ing` that a done is valid only after a codeword end has loaded the job (`make mutant-M04`, 70 s with its unit test, 2 s of proof); M37 replaces M19 and M38 replaces M33, whose lines are gone; 15 rows in control logic and 15 in data paths, as the class column of `dv/mutants/mutants.tsv` gives | 30 one-line faults, half in control logic; every row killed or proved, at most two waived | `make mutants` |
| Formal proofs | 13 of 13 proved: FIFO at depths 1 to 4, reset synchronizer, buffer-manager ownership and priority with the registered slot grant, completion arbiter, request port with the response hold, tracking-cache ordering and recovery-engine turns (three tasks) by abc pdr, in-order `CQ_TAIL` publication by k-induction at depth 6; the longest, `formal-cbm`, took 125 s in this tree's `.ci/run` on 8 cores | every proof finishes | `make formal`, in `.ci/run` |
| Murphi models | every run as expected: the message models pass and each variant without one design rule stops on its error; the cycle model with the registered slot request and grant 154,304 states in 131 s, the longest run; the soft-fault model 754,283 states in 107 s | every model passes in under 5 minutes | `make model`, the previous tree (the Murphi models are unchanged) |
| Setup, default build, slow corner (1.08 V, 125 C), before placement, this tree | worst +1.429 ns, on the interrupt output `irq` after hold repair (+2.037 ns before it, on `s_rsp_ready`), no failing endpoint; the worst path into a unit +2.828 ns (`s_rsp_tag` to the repeat marks of the first step in `tkn_rrs`); no input reaches an output through logic alone | no negative slack at 80 MHz, no input-to-output path | `make synth` |
| Hold, default build, fast corner (1.32 V, -40 C), ideal clock, this tree | worst +0.004 ns after OpenROAD's hold repair of the netlist (5,676 buffers, 0.093 mm2), on a fill-counter flop of `tkn_cbm` to a slot macro; -0.270 ns before it, on SRAM data and address pins and flop-driven outputs | no negative slack | `make synth` |
| Standard-cell area, default and `TKN_SOFT=0`, this tree | 7.743 mm2 (421,365 cells) and 5.031 mm2 (277,680 cells) with their hold buffers, a share of 65.0% | `TKN_SOFT=0` at most 40% of the default | `make synth`, `make synth-soft0` |
| Layout, unit by unit | 7 of 11 blocks pass on this tree's RTL: `tkn_rlt` (setup +1.112 ns, hold +0.100 ns), `tkn_cnu_lanes` (+0.350, +0.105), `tkn_out` (+0.255, +0.176), `tkn_enc` (+1.862, +0.184), `tkn_cbm` (+0.279, +0.111), `tkn_sfb` (+0.236, +0.013) and `tkn_reg` at 4 jobs in flight (+0.254, +0.162), every net routed and no DRC; `tkn_cnu` failed in global placement at its second attempt, and the other three did not run on this tree, as the place-and-route section gives | every block: every net routed, no DRC, no negative slack | `make pnr` |
| Declared on-chip RAM, this tree | 343,808 bits in 84 macros holding 614,400 bits, itemized in the on-chip RAM table | at most 336 Kibit (344,064 bits), itemized | `make synth` |
| Gate-level reset from unknown state, default and `TKN_SOFT=0` netlists of this tree | both PASSED, 163 checks each: 15 control and 18 data outputs unknown before reset, every output known in and after reset, `PREADY` low in reset, an APB read offered in the first cycle after reset completes on edge 4, 24 register reset values, the two wait states of the remote ranges, and a write and read-back correct (Icarus 13, cell models without timing, 62 s and 41 s of simulation), on the netlists of the synthesis above with their hold buffers | every control output known after reset | `make gate-reset` |
| Gate-level top-level test, default netlist of this tree | both PASSED against the C model's expected records and data: `top_corrected_page` (6 hard pages at RBER 1e-3 to 2.5e-3 through ingest, the bit-flipping decoder, output and the completion ring, 58,500 cycles in 18 s) and `top_clean_page` (register reset values and access, 4 clean pages, 24,698 cycles in 8 s); Verilator 5.052 on the netlist of the synthesis above flattened to Liberty functions, from random initial values, with this tree's testbench, 28 minutes in all on 2 jobs beside CI | passes one top-level test | `make gate-top` |

Coverage per unit folder of `rtl/`, as `make coverage-report` reports it on the data of this tree's `.ci/run`. Verilator
counts the lines of procedural blocks and the branches of `if`, `case` and
`?:`, so continuous assignments without a condition have no points.

| Unit | Lines | Branches |
|---|---|---|
| `bfd` | 302 of 305 | 52 of 52 |
| `cbm` | 257 of 257 | 138 of 138 |
| `cnu` | 95 of 95 | 54 of 54 |
| `common` | 86 of 86 | 46 of 46 |
| `enc` | 223 of 223 | 96 of 96 |
| `ing` | 278 of 278 | 112 of 112 |
| `lsd` | 335 of 335 | 94 of 96 |
| `out` | 278 of 278 | 88 of 88 |
| `reg` | 749 of 749 | 243 of 244 |
| `rlt` | 157 of 157 | 36 of 36 |
| `rrs` | 1,549 of 1,558 | 532 of 538 |
| `sfb` | 414 of 415 | 137 of 138 |
| `top` | 5 of 5 | 2 of 2 |

`make synth` and `make synth-soft0` ran one after the other on this tree
(84 minutes in all, beside a layout run). After Yosys, OpenROAD inserts
hold buffers into each netlist (`syn/hold_repair.tcl`), timed at both
corners with an ideal clock and the pin loads alone, because no synthesis
step inserts them and the flops that drive SRAM macro pins and outputs
miss hold without them. The repair adds no buffer that would take a setup
path below zero. OpenSTA then times the repaired netlist, which is also the
one the gate-level tests take. The layout flow repairs hold again on its
own netlists. The default build took 5,676 buffers (0.093 mm2, 39 minutes
of repair) and the `TKN_SOFT=0` build 773 (0.013 mm2, 5 minutes). Before
the repair the worst hold slack was -0.270 ns and -0.185 ns, on SRAM data
and address pins and on flop-driven outputs. The slack of a unit is that
of the worst path ending at one of its flops or macro pins, so the hold
figure of `tkn_cbm` is from its own fill counter to the slot macros.

| Unit | Cells | Cells (mm2) | Macros (mm2) | Setup, slow (ns) | Hold, fast, after repair (ns) |
|---|---|---|---|---|---|
| `tkn_rrs` | 137,296 | 2.860 | | +2.828 | +0.123 |
| `tkn_cnu` | 71,500 | 1.138 | 1.731 (11) | +4.890 | +0.005 |
| `tkn_reg` | 52,808 | 0.950 | | +4.109 | +0.129 |
| `tkn_lsd` without `tkn_cnu` | 43,156 | 0.879 | 4.169 (56) | +6.903 | +0.010 |
| `tkn_bfd` | 40,173 | 0.585 | | +7.344 | +0.123 |
| `tkn_sfb` | 21,910 | 0.380 | | +7.262 | +0.128 |
| `tkn_enc` | 22,484 | 0.349 | | +5.720 | +0.123 |
| `tkn_ing` | 14,662 | 0.273 | | +6.120 | +0.128 |
| `tkn_out` | 9,265 | 0.167 | | +7.984 | +0.123 |
| `tkn_cbm` | 6,165 | 0.129 | 1.540 (16) | +6.623 | +0.004 |
| `tkn_rlt` | 1,240 | 0.017 | 0.049 (1) | +6.414 | +0.029 |
| Top level | 706 | 0.014 | | +11.072 | +0.177 |
| Output ports | | | | +1.429 | +0.043 |
| Total | 421,365 | 7.743 | 7.489 (84) | +1.429 | +0.004 |

The cell counts include the hold buffers. The worst setup path is the
interrupt output `irq`, from an enable flop of `tkn_reg` through the hold
buffers of that output; before the repair it was the registered mask of the
response port to `s_rsp_ready` (+2.037 ns). No input reaches an output
through logic alone, and the bit-flipping decoder's syndrome loop has
+7.809 ns over 23 cells. `tkn_rrs` holds the 24 first-step entries of
`auto` pages with their age matrix and one-hot matches, and the 13 kept
retry sets of each of the 8 contexts (5,824 flops).

The `TKN_SOFT=0` build, by `make synth-soft0`, in mm2 of standard cells:

| Unit | Cells (mm2) | Share of the build |
|---|---|---|
| `tkn_rrs` | 2.542 | 50.5% |
| `tkn_reg` | 0.949 | 18.9% |
| `tkn_bfd` | 0.598 | 11.9% |
| `tkn_enc` | 0.351 | 7.0% |
| `tkn_ing` | 0.277 | 5.5% |
| `tkn_out` | 0.159 | 3.2% |
| `tkn_cbm` | 0.123 | 2.5% |
| `tkn_rlt` | 0.017 | 0.3% |
| Total | 5.031 (277,680 cells) | 65.0% of the default's 7.743 |

The gate-level tests take the netlists of `make synth` and
`make synth-soft0`. The reset test runs in Icarus with the kit's cell models
(`libs.ref/sg13g2_stdcell/verilog`, `-gno-specify`) and the SRAM models of
`dv/macros`, so every flop and RAM word starts at X. Icarus runs the default
netlist at a few cycles a second, too slow for a page, so `make gate-top`
runs the top-level testbench in Verilator instead. Yosys reads the cells
from their Liberty functions (typical corner) and flattens the netlist
around the macros, and a wrapper named `tkn_top` stands in for the RTL.
Verilator starts every flop at a random value, not X, and the bound
checkers of `dv/checkers` are left out, because they name RTL signals. The
build of this tree's netlist took 20 minutes of Verilator and the C++
compiler on 3 jobs beside CI; the previous tree's took 6 minutes of Yosys
(peak 8.8 GB) and 32 minutes on 2 jobs (peak 5.2 GB).

## On-chip RAM

Every array behind the RAM wrapper counts at its declared depth times width;
the IHP macros hold more.

| Array | Unit | Organization | Declared bits | Macros |
|---|---|---|---|---|
| Hard slots | `tkn_cbm` | 4 x 145 x 128 | 74,240 | 16 x 2P 256x32 |
| APP memory | `tkn_lsd` | 7 slices of 145 x 128 | 129,920 | 28 x 2P 256x32 |
| Edge signs | `tkn_cnu` | 551 x 128 | 70,528 | 4 x 2P 1024x32 |
| Row data | `tkn_cnu` | 120 x 224 | 26,880 | 7 x 2P 256x32 |
| V2C FIFO | `tkn_lsd` | 38 x 896 | 34,048 | 28 x 2P 64x32 |
| Tracking cache | `tkn_rlt` | 256 x 32 (1,024 entries of 8 bits) | 8,192 | 1 x 1P 256x32 |
| Total | | | 343,808 of 344,064 | 84 macros, 614,400 bits |

With `TKN_SOFT=0` only the hard slots and the tracking cache remain.

## Place and route

The default build (about 348,000 cells and 84 macros) is far past what the
stock OpenROAD flow takes in one run, so `make pnr` lays it out unit by unit,
from the one configuration in `syn/config.mk` and the one SDC in
`syn/tkn_top.sdc`. Every unit is a block of its own, with two exceptions:

- Ingest and the bit-flipping decoder form one block, `tkn_hdp`
  (`rtl/top/tkn_hdp.v`), which `tkn_top` also instantiates. The 1,920-bit
  syndrome passes from one unit to the other in one cycle, and no real
  partition would place it on pins, so it stays inside this block.
- The check-node unit `tkn_cnu` sits inside the layered decoder and is
  split. One group of 16 check lanes (`tkn_cnu_lanes`) is laid out once and
  placed 8 times in `tkn_cnu` as an abstract (a LEF view and a timing model
  at each corner), and `tkn_cnu` with its 11 SRAM macros enters `tkn_lsd` as
  an abstract in turn. The lane group's grid stops at Metal5, which
  `tkn_cnu` straps with TopMetal1, and `tkn_lsd` straps the TopMetal1 of
  `tkn_cnu` with TopMetal2.

Every block gets the 80 MHz clock. Its port delays are given against the
clock as it arrives at one flop of the block (`-reference_pin` in
`syn/tkn_top.sdc`), so at each corner a port models a neighbour's flop on
the same tree: outputs settle within 3.75 ns and hold 0.3 ns after that
edge, and inputs are assumed to arrive only at 5.0 ns and to hold only
0.1 ns, which leaves 1.25 ns of setup and 0.2 ns of hold for the route
between two blocks and the skew between their trees. No path crosses a
block from an input to an output through logic, so only the ports between
`tkn_cnu`, its lane groups and `tkn_lsd` have settle times of their own
(`settle_budget` in the same file, `doc/architecture.rst`, Port timing).
The constraints have no timing exception. Pins
are spread along the die's edges at least 3 tracks apart, and the die of
`tkn_sfb` is sized by its pin count (`doc/architecture.rst`,
Layout). The slot macros of `tkn_cbm` are placed by hand
(`syn/cbm_macros.tcl`), the others by the macro placer. A block passes with
every signal net routed, no violation left by the detailed router, no
negative setup or hold slack at the slow (1.08 V, 125 C) and fast (1.32 V,
-40 C) corners, timed with the extracted parasitics after hold repair. The report
also gives the insertion delay of the reference flop beside the block's
minimum, mean and maximum at both corners. A block
that was not run, or whose flow stopped, fails.

Every block is laid out whole except `tkn_cnu`, which is split into 8
placed abstracts of one lane group, and `tkn_reg`, which is reduced to 4
jobs in flight. A run
cannot be resumed, so it must end within four hours on 3 cores beside a
second run. Blocks of 11,000 to 13,000 cells took 68 to 77 minutes and the
denser lane group of 11,629 cells 122 minutes, while `tkn_cnu` laid out
whole (71,361 cells) and `tkn_reg` on the previous RTL were stopped in their
first detailed-route pass after 107 and 142 minutes. A block is therefore
laid out near 25,000 cells and at most about 32,000 (`doc/architecture.rst`,
Block size). The table gives the four blocks past 40,000 cells in
`make synth`, as the layout flow's own synthesis of each block alone counts
them on this tree (the flow's `synth` step with `TKN_BLOCK` set, on one
core, `tkn_lsd` with `tkn_cnu` as a black box). The 4-job `tkn_reg` was
synthesized the same way through its `JOBS` parameter. The other smaller
sizes were synthesized from a copy of `rtl/include` with the constants
changed, which also narrowed the job ids on the ports of `tkn_reg`.

| Block | Size | Cells | Port bits | Use |
|---|---|---|---|---|
| `tkn_reg` | full, 32 jobs in flight | 56,766 (1.033 mm2) | 1,583 | `make synth` |
| `tkn_reg` | 16 jobs | 41,139 | 1,578 | |
| `tkn_reg` | 8 jobs | 33,409 | 1,573 | |
| `tkn_reg` | 4 jobs, `JOBS` 4 | 29,326 | 1,583 | layout |
| `tkn_rrs` | full, 8 recovery contexts, 32 jobs and 32 tags | 65,271 (1.467 mm2) | 817 | `make synth`, and layout for now |
| `tkn_rrs` | 4 contexts | 47,784 | 817 | |
| `tkn_rrs` | 2 contexts | 39,574 | 817 | |
| `tkn_rrs` | 2 contexts, 8 jobs and 8 tags | 32,236 | 789 | layout, once the RTL has the parameters |
| `tkn_rrs` | 2 contexts, 4 jobs and 4 tags | 30,850 | 775 | |
| `tkn_hdp` | full | 64,560 (0.978 mm2) | 919 | `make synth` and layout |
| `tkn_hdp` | its `tkn_ing` alone | 14,843 | 2,374 | |
| `tkn_hdp` | its `tkn_bfd` alone | 49,339 | 2,489 | |
| `tkn_lsd` | full, `tkn_cnu` as a black box | 39,225 (0.823 mm2) and 56 SRAM macros | 1,960 | `make synth` and layout |

The sizes of `tkn_reg` and `tkn_rrs` in this table were counted on the
previous tree. On this tree `make synth` counts 52,573 cells for `tkn_reg`
and 137,257 for `tkn_rrs`, whose first-step entries and kept retry sets
put it further from a layout within four hours.

The jobs in flight of `tkn_reg` are its parameter `JOBS` (32 by default),
which it passes to each of its modules that holds a job. Its ports keep
their 5-bit job ids and every register keeps its layout, so the reduced
block has the same 1,583 pins. `syn/config.mk` sets `JOBS` to 4 for the
`tkn_reg` block while `TKN_PNR_REDUCED` is 1, the default, so `make pnr`
lays it out at 4 jobs, and `TKN_PNR_REDUCED=0` lays it out at full size.
`make synth` leaves the parameter at its default. The sizes that scale
`tkn_rrs` are still local constants of `rtl/include/tkn_defs.vh` and
`rtl/include/tkn_rrs_ctx.vh`, which every unit includes, so `syn/config.mk`
cannot set them for one block. Until its RTL takes them as parameters,
`make pnr` lays `tkn_rrs` out whole, and it is not expected to finish
within four hours. `tkn_hdp` and `tkn_lsd`
have no count to reduce, because their lanes are the 128 bits of the code's
circulant. `tkn_hdp` is laid out whole and is not expected to finish
either. `tkn_lsd`, below 40,000 cells in this count, is laid out whole
after `tkn_cnu` and is the nearest of the four to the limit.

You select blocks with `PNR_BLOCKS` and the cores of each run with
`SYN_CORES`, for example
`make pnr PNR_BLOCKS=tkn_out SYN_CORES=3`. Blocks listed together run one
after another, and runs of different blocks can go side by side in one
build folder. `make pnr-report` prints the table below from the reports of
the runs in the build folder.

The runs of this release used 3 cores each (`SYN_CORES=3`), two at a time,
with simulations on the other cores. The RTL and constraints of `tkn_rlt`,
`tkn_cnu_lanes`, `tkn_out`, `tkn_enc`, `tkn_cbm`, `tkn_sfb` and `tkn_reg`
in those runs equal this tree's, and the lower rows are of the previous release's RTL and
constraints.

| Block | Tree | Stage reached | Nets (unrouted) | DRC | Setup WNS / TNS slow (ns) | Hold WNS fast (ns) | Insertion slow min / mean / max, reference (ns) | Insertion fast min / mean / max, reference (ns) | Cells (mm2) | Macros | Steps / wall (min) | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `tkn_rlt` | this tree | finish | 1,665 (0) | 0 | +1.112 / 0 | +0.100 | 0.429 / 0.475 / 0.497, 0.484 | 0.194 / 0.241 / 0.257, 0.249 | 1,532 (0.020) | 1 | 39 / 54 | PASS |
| `tkn_cnu_lanes` | this tree | finish | 11,925 (0) | 0 | +0.350 / 0 | +0.105 | 0.435 / 0.574 / 0.590, 0.573 | 0.195 / 0.252 / 0.273, 0.246 | 11,629 (0.170) | 0 | 109 / 122 | PASS |
| `tkn_out` | this tree | finish | 11,031 (0) | 0 | +0.255 / 0 | +0.176 | 0.455 / 0.609 / 0.640, 0.623 | 0.218 / 0.287 / 0.320, 0.303 | 10,778 (0.186) | 0 | 44 / 53 | PASS |
| `tkn_enc` | this tree | finish | 23,220 (0) | 0 | +1.862 / 0 | +0.184 | 0.720 / 0.750 / 0.779, 0.736 | 0.328 / 0.347 / 0.371, 0.340 | 23,279 (0.355) | 0 | 132 / 140 | PASS |
| `tkn_cbm` | this tree | finish | 15,170 (0) | 0 | +0.279 / 0 | +0.111 | 1.083 / 1.200 / 1.422, 1.102 | 0.527 / 0.605 / 0.731, 0.540 | 14,430 (0.209) | 16 | 36 / 42 | PASS |
| `tkn_sfb` | this tree | finish | 27,029 (0) | 0 | +0.236 / 0 | +0.013 | 0.717 / 0.759 / 0.799, 0.734 | 0.325 / 0.359 / 0.388, 0.337 | 26,338 (0.426) | 0 | 76 / 81 | PASS |
| `tkn_cnu` | this tree | global placement diverged (GPL-0305) with 54.4% of the tiles overflowed | | | | | | | | 11 and 8 lane groups | 20 | FAIL |
| `tkn_cnu` | this tree, first attempt | global placement, 37.8% of the tiles overflowed in the routability loop | | | +0.084 in timing-driven placement | | | | | 11 and 8 lane groups | 39 | stopped |
| `tkn_reg`, 4 jobs | this tree | finish | 32,118 (0) | 0 | +0.254 / 0 | +0.162 | 0.812 / 0.881 / 0.977, 0.905 | 0.366 / 0.434 / 0.528, 0.453 | 31,781 (0.562) | 0 | 67 / 72 | PASS |
| `tkn_reg` | previous | detailed route, first pass 90% through with 48,198 violations | | | -0.008 after global route and repair | +0.200 after global route (6,025 hold buffers at the clock tree) | | | 1.215 mm2 placed, 30% of the die | 0 | 142 | stopped |

`tkn_out` passed on its registered counter port with +0.255 ns of setup.
`tkn_enc` passed at its second attempt. Its first, on a 40% core at
density 0.60, met setup after global routing but left 18,085 violations
after the first detailed-route pass, nearly all Metal2 spacing and shorts
in the parity generator's XOR network, and was stopped after 108 minutes.
On a 25% core at density 0.40 (`syn/config.mk`) the router still began
with 16,114 violations after its first pass, but had 360 after the
fourth and none after the sixth, and the repair after antenna fixing
routed clean in three more.

`tkn_cbm` passed at its third attempt, with the ingest write port and the
codeword's done registered before the slot macros (design review row 71).
Its second attempt, on the RTL before that change, routed clean but missed
setup by 0.046 ns and hold by 0.048 ns on paths from the ingest write port
straight into the slot macros, which are spread over a die 3,200 um wide.
The decoder's ports into the slot macros met timing in the passing run,
with the worst setup path on the output queue (`cbm_out_job`).

The lane group of `tkn_cnu` passed on the retimed RTL, whose groups
register their own copies of the s2 tags and signs, with its pins on the
left and right edges. `tkn_cnu`, on the macro plan of 2,600 x 3,300 um with
the groups in two columns beside one column of memories, reached global
placement with +0.084 ns in the timing-driven step, against -1.95 ns and
49.8% overflowed tiles on the earlier plan, and was stopped after 39
minutes so that CI could run on the whole machine. Its second attempt, on
the same plan after the lane group was laid out again in 27 minutes (PASS,
+0.350 ns), stopped after 20 minutes when global placement diverged
(GPL-0305) with 54.4% of its tiles overflowed, so the plan of 2,600 x
3,300 um is too dense for the stock placer and needs a larger die or fewer
lane groups per block. `tkn_reg` passed at 4 jobs in flight, on its
narrow table ports and without the retry table's kept copy, in 72 minutes;
the lower row of `tkn_reg` stands for its previous RTL, which had 4,045
port bits and paths from inputs to outputs, and whose hold buffers are
design review row 68.

## Known issues

Each line is a target not met or not measured, a test that fails with its
reason, or a weakness that a review, a probe or a test found. Release 1.0
needs every layout block to pass `make pnr` on the release's RTL, so this
release is not 1.0: the layout line below says where the runs stand.

- `make pnr` passes for 7 of the 11 layout blocks on this release's RTL:
  `tkn_rlt`, the lane group `tkn_cnu_lanes` of the split `tkn_cnu`,
  `tkn_out`, `tkn_enc`, `tkn_cbm`, `tkn_sfb` and `tkn_reg` at 4 jobs in
  flight. These four keep the release from 1.0:
  - `tkn_cnu` failed its second attempt: global placement diverged
    (GPL-0305) with 54.4% of the tiles overflowed. Its best figure stands
    from the first attempt, +0.084 ns of setup in timing-driven placement
    with 37.8% of the tiles overflowed, stopped after 39 minutes. `tkn_lsd`
    takes its abstract, so it has not run either.
  - `tkn_rrs` and `tkn_hdp` did not run in this release. `tkn_rrs`
    (about 160,000 cells in `make synth` of this tree) still needs its recovery contexts,
    jobs and tags as RTL parameters before it can be laid out reduced, and
    `tkn_hdp` (64,560) has no size to reduce (Place and route, above); at
    full size neither is expected to finish within four hours on 3 cores.
- The `TKN_SOFT=0` build misses its area target: `make synth-soft0` of this
  tree gave 5.031 of 7.743 mm2 with the hold buffers of each build, a share
  of 65.0% against at most 40%, so `make synth-soft0` fails. The largest
  contributors of that build are `tkn_rrs` 2.542 mm2 (50.5%), `tkn_reg`
  0.949 (18.9%), `tkn_bfd` 0.598 (11.9%), `tkn_enc` 0.351 and `tkn_ing`
  0.277 mm2. The first-step entries
  of `auto` pages and the kept retry sets of the contexts added about
  1.4 mm2 of flops and matching logic to `tkn_rrs` in both builds; they
  are the storage that the rules of the first step and of tried sets need,
  and the on-chip RAM budget has 256 bits left, so neither can move into
  RAM. The next largest store in flops is the per-record statistics of
  `tkn_reg_cq` (256 records of 16 bits, up to 0.32 mm2), read once when
  `CQ_TAIL` publishes a record; moving it to memory needs a read-back of the
  completion ring, which the specification does not allow. The share
  reaches 40% only when the logic that both builds share shrinks from about
  4.7 mm2 to about 1.8 mm2. Clock-gate wrappers for held flop groups were
  not tried.
- `tkn_reg` is laid out at 4 jobs in flight, not at its full 32, and
  `tkn_rrs` at 2 recovery contexts, 4 jobs and 4 tags, not at 8, 32 and 32;
  the full sizes are synthesized and timed by `make synth` only. The full
  `tkn_rrs` (165,838 cells in the layout flow's synthesis) took almost six
  hours to lay out on the previous RTL and missed hold by 0.062 ns.
- `test-unit_rrs_small`, the unit test of `tkn_rrs` at the layout size, fails
  and is listed in `KNOWN_FAILING`. In `ladder_random_1` (about cycle
  67,360) both contexts are busy, one of them with a job whose last record
  has just been sent, and both first-step entries are held, one by the same
  job id admitted again. The next `auto` job's first read then waits about
  12 cycles for an entry, until the old context goes idle in its next engine
  turn, and the checker's `a_entry_no_recovery` fires. The specification
  says that while every entry is held a context is free, which is not true
  for that turn; the wait is bounded by one engine turn, not by a recovery.
  The same state is possible at full size with 24 entries and 8 contexts
  held, which no test reaches. The other 110 cases of the test pass at the
  small size when the run continues past the assertion.
- The parameters that size `tkn_rrs` for layout are meant to leave the full
  size unchanged, but the equivalence of the full-size block with the RTL
  before them is not proved: a Yosys equivalence run proved 69,115 of
  103,176 points without a failure before it ran out of time and memory.
  Both versions have the same 1,016 flop words, and after synthesis the
  same 6,075 flop bits and 137,292 against 136,821 cells. The unit test of
  `tkn_rrs` in all three builds and the top-level recovery tests pass.
- The stock flow spends most of a small block's time in pin access, before
  global routing and again before detailed routing.
- The port delays refer to one flop of each block, the first standard-cell
  flop by name whose output reaches another endpoint. Neither block of a connection counts the skew between a
  neighbour's flop and that neighbour's reference flop, which the layout
  report prints. The settle times of the ports between `tkn_cnu`, its lane
  groups and `tkn_lsd` are estimates from one placement of `tkn_cnu`; the
  lane group met them with +0.350 ns of setup and `tkn_cnu` with +0.836 ns,
  and `tkn_lsd` has not finished a layout.
- Timing of the whole design is known only before placement, without wire
  parasitics (`make synth` of this tree: closest path into a unit +2.828 ns
  in `tkn_rrs`; hold +0.004 ns after the netlist's hold repair, -0.270 ns
  before it on SRAM data and address pins). The hold buffers of `make synth`
  are inserted with an ideal clock and no wires, so they say nothing about
  the hold of a layout, which the layout flow repairs on its own. Inside each APP slice the read address passes
  one multiplexer after its flops before it reaches 4 macros.
- `top_recovery_mix_tables` and `top_recovery_mix_ring` count an `auto` page
  as in recovery from its first failing codeword and a soft-policy page from
  the fetch of its descriptor. Neither test writes `PAGE_LEVELS` during
  traffic, and the completion ring is held back only by a record write
  error.
- Two retry-table commits written back to back before the sequencer takes
  the first merge into one, which the ports show only through the take
  bound.
- While the batch queue of `hard` jobs is full and a read that repeats a
  `hard` job's first read still has an undelivered codeword, every response
  waits one cycle at the port, and a response that would give a codeword up
  is held until the queue has room. `top_hard_batch_full`,
  `top_rsp_hold_bound` and `top_rsp_backpressure` check that the hold ends
  within the specification's bound of 32 completion records. While the
  batch queue is full, no new `hard` job sends its first read; the
  specification allows this but does not say it.
- While a hard codeword waits for a hard slot with a beat of a soft read
  behind it in the skid buffer of ingest, `tkn_rrs` holds the soft working
  set, neither converting nor freeing it, until that beat has left ingest
  (design review row 69, `top_soft_skid_slot_wait`). The wait lasts as long
  as every hard slot is held, for example by held AXI writes.
- The checker of `tkn_reg_cq` binds the job-id width of the default build,
  so a simulation of `tkn_reg` with fewer than 32 jobs (`JOBS`) needs it
  bound to the block's own width; only synthesis and lint have run below 32.
- At most 4 write jobs can be in flight.
- While all 24 first-step entries are held, a first read waits until the
  earliest first step ends (3,515 cycles after admission seen in
  `top_admit_many_failing`, where 24 pages read at once); the specification
  allows this wait, which one entry per job in flight (about 2,700 more
  flops) would remove.
- The scoreboard's recovery model checks one outcome for every choice of the
  ladder, and leaves open only timing: a retry-table commit may be taken up
  to the specification's 80 cycles after its write unless a test has read
  `TABLE_COMMIT` bit 0, a hard step's settings may be taken within 2 cycles
  of the response before it and a soft step's up to 256 cycles after the
  event before it, a sweep may take up to 4,096 cycles, and the
  centre of a soft-policy sequence may be looked up at any time, although
  the specification fixes it at the cycle the page takes its context. A
  tracking lookup made between a success and its published record may
  return the old or the new code, since the specification gives that window
  no length in cycles.
- `top_soft_llr_switch` changes the LLR table between soft codewords whose
  conversions are about 3,500 cycles apart, because the next codeword waits
  for the soft working set, and no mutant has been drawn on the faults of
  design review rows 63 and 67, so the boundary tests are not shown to
  catch them. CI runs most of the boundary tests on one seed. Outside CI,
  on trees of this release before its last merges, new seeds of `top_apb_remote` (7, and 3 in each of the other builds),
  `top_commit_storm` (15), `top_commit_pending_write`,
  `top_commit_soft_centre`, `top_commit_dropped_track`, `top_rsp_all_tags`,
  `top_rsp_hold_marks` (15), `top_soft_llr_switch`,
  `top_soft_llr_commit_sweep`, `top_full_rate_backpressure`,
  `top_throughput` and `top_recovery_mix_tables` (3) found no fault at the
  ports. They found three faults of the testbench, all fixed: the storm's
  first page could recover before the storm began, the hold check of
  `top_rsp_hold_marks` refused the one-cycle wait that the specification
  allows, and the recovery model dropped a reading of a retry scan
  (`top_commit_storm` seed 112). That last fix landed after this tree's
  `.ci/run`. On it, `top_commit_storm` passed on 15 seeds and the model's
  self-test passed. The 50 recovery, commit, engine and response tests of
  the default build also passed on their CI seeds.
- The recovery model follows at most 64 open states of a page, 1,024 next
  reads and 40 reads, and fails the test beyond them; `top_commit_storm`
  peaks at 7 states.
- Counter saturation is driven by the statistics case of the unit test of
  `tkn_out`; from the ports only `CNT_CORR_BITS` saturates from zero.
- The short accuracy run in `make test` sits exactly at its limit (9
  failures of 9 allowed), and the reset LLR table `0xFDB97531` fails 9.5% at
  the accuracy RBER, against 1.7% for the table computed from the channel.
- Mutant M25 (a check lane's tie on the smallest magnitude) survives and is
  waived: with a tie both scaled minima are equal, so no message can change.
- The hazard scoreboard of `tkn_lsd` never stalls with the committed code's
  edge order; only the unit test with a reversed edge order exercises it.
- The proofs stub the RAMs, so they prove no data, take the neighbours of
  `tkn_cbm`, `tkn_rrs_req`, `tkn_reg_cq` and `tkn_rrs_eng` as assumptions,
  and leave out the sweep lengths of `tkn_rlt`. The engine proof, in three
  tasks (`formal-rrs_eng_turns`, `_reserved`, `_cpl`), proves the engine's
  turns, not the 64-cycle bound itself; the bound is asserted in the checker
  of `tkn_rrs` in every test. The side queues of `tkn_rrs` and the take of a
  retry-table commit are not proved. Each proof is given 30 minutes before
  it counts as failed.
- The engine rules out the case of an outcome that arrives while its
  context waits for a table or lookup result (a context asks for one only
  between reads), so `top_engine_wait_table` checks that case at the ports
  and the checker of `tkn_rrs` asserts that it never occurs; it has no
  cover point.
- The checkers of `tkn_rst_sync` and of the recovery engine's request port,
  completion arbiter and turns run in the top-level tests only, not in the
  unit tests of `dv/unit/common` and `dv/unit/rrs`.
- The Murphi models leave out tags and the request port's priority, take one
  soft step per cycle, and check hard-read and soft-read faults in separate
  runs, because together they run past five minutes. The cycle model takes
  the registered slot request and grant, but ingest asks at a codeword's
  first beat, the cut codeword stands for every malformed one, and the soft
  side sends only the centre read; with an offset read as well it ran past
  five minutes. `make model` ran on a tree with the same Murphi models.
- No test sends a request for the soft working set while it is taken:
  `tkn_rrs` keeps a waiting codeword in its own soft queue and asks only
  after the set is free again, so `cov_cbm_sws_regrant` counts a grant
  within 128 cycles of the set coming free instead.
- Several files of `tkn_rrs` pass 700 lines, most of it port lists and
  declarations; each has under 600 lines of logic.
- `make elab-blocks` follows adders and wide multiplexers as whole cells,
  so it can list a path that does not exist, though it never misses one.
- The gate-level top-level tests run in Verilator from random initial
  values, not from X, and without the bound checkers; only the reset test
  starts from X, in Icarus. `make gate-top` needs about 9 GB and about 40
  minutes, so it stays outside CI.
- `.ci/run` on this tree took 1,069 s with `RUN_JOBS=7` on 8 cores and
  6,198 CPU seconds in its targets, about 52 minutes of work for 2 cores,
  so the aim of half an hour on 2 cores is missed; the previous tree took
  90.3 minutes with `taskset -c 0,1` and `RUN_JOBS=2` beside synthesis, and
  no 2-core or idle-machine run was made on this tree. On the previous tree
  the largest targets were `test-top_recovery_mix_ring` (845 CPU
  seconds over its 4 seeds), the three top-level builds, the unit test of
  `tkn_lsd` and the proofs of `tkn_cbm` and `tkn_rrs_req` (492 and 459).
  One simulator build per unit testbench is not possible without dropping a
  view, because the `TKN_SOFT`, `TKN_RLT`, synthesis and reversed-code views
  each elaborate other RTL, and coverage, which every simulator build
  carries, about doubles the run time of a top-level test. In a profile of
  `top_random`, 15% of the time went to Verilator's runtime asking in every
  assertion and cycle whether assertions are on.
