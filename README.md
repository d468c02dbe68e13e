# Takin-ECC

Takin-ECC is a TLC NAND read-path ECC and read-recovery subsystem in
Verilog-2005. It corrects 18,560-bit codewords of a rate-0.897 quasi-cyclic
LDPC code (15 x 145 circulants of 128, a 2,048-byte sector and 32 bytes of
metadata each, eight to a 16 KiB page) for a mass-memory controller on IHP
SG13G2 at 80 MHz. Firmware posts 32-byte descriptors to a job ring and reads
16-byte completion records from a completion ring.

This release holds the read path from descriptor to completion: registers
and rings, the request port, ingest with descrambling and the on-the-fly
syndrome, the four-slot buffer manager, the bit-flipping decoder and the
output unit. The soft decoder, the recovery ladder, the tracking cache and
the write encoder are specified but not yet built; see the known issues.

```
 APB4 ──► tkn_reg ◄──────── AXI4 master (64-bit) ───────► memory
            │  ▲ descriptors, completions, tables           ▲
            ▼  │                                            │ data, metadata
         tkn_rrs ──► request port ──► channel controller     │
            │  ▲  ◄── responses ◄──        │                 │
            │  │                   16-bit AXI4-Stream        │
            │  │                           ▼                 │
            │  └──────── tkn_ing ──► tkn_cbm (4 hard slots) ──► tkn_out
            │                             │   ▲
            │                             ▼   │
            │                           tkn_bfd
            └── (planned) tkn_rlt, tkn_sfb, tkn_lsd, tkn_cnu, tkn_enc
```

## Features of this release

- APB4 registers with the full register map, interrupt, drain and halt/resume
  of both rings; descriptor fetch and admission with completion-entry
  reservation; 32 jobs in flight; record writes in any order with `CQ_TAIL`
  published in job order.
- Request port with 32 tags; first hard read of every job; one repeat per
  codeword after a FAIL or a stream error, only for the codewords not
  delivered intact.
- Ingest of the 16-bit stream at one beat per cycle: tag and index checks,
  short and long codeword detection, descrambling, raw ones count, erased
  detection, syndrome and syndrome weight through one time-shared rotator.
- Four hard slots with exclusive ownership, decoder dispatch in arrival order
  and the slot-priority rule that prevents the slow-output deadlock.
- Column-serial gradient bit-flipping decoder, one 128-bit column block per
  cycle, thresholds by syndrome weight, a staircase sweep for the parity part,
  at most 8 iterations with no bubble between them.
- CRC-32 check before any write, sector and metadata writes in bursts of at
  most 16 beats that never cross 4 KB, statistics counters.
- Builds `TKN_SOFT` and `TKN_RLT` as top-level parameters; the ports never
  change.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, with `rtl/tkn.f` listing the design |
| `rtl/include/` | `tkn_defs.vh` (widths, fields, registers) and the generated `tkn_code.vh` |
| `dv/model/` | C reference model, called from the testbenches over DPI |
| `dv/tb/` | top-level testbench and tests |
| `dv/unit/` | unit testbenches |
| `dv/checkers/` | bound SystemVerilog checkers |
| `dv/murphi/` | Murphi models of slot ownership and completion order |
| `dv/mutants/` | mutant table |
| `doc/` | `interface.rst` (specification), `architecture.rst`, `design_review.rst`, `model_check.rst`, `mutants.rst` |
| `sw/tkn_regs.h` | register header for software |
| `syn/` | elaboration checks, synthesis and layout scripts |
| `tools/` | code generator, test runner, mutant script |

## Running

The test command is `make ci` (lint, elab, test and the mutants of the
units whose own tests pass). `.ci/run` installs what it needs and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, `TKN_SOFT=0`, `TKN_RLT=0` and macro-tiled views |
| `make elab` | Yosys reads each build and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests, model self-tests and top-level tests |
| `make mutants` | the mutant table's rows of the units whose tests pass |
| `make model` | Murphi models (Debian package `rumur`), outside CI |
| `make bf-rate` | bit-flipping success rate of the model at RBER 1e-3 |
| `make synth` | Yosys and OpenSTA on IHP SG13G2 at 80 MHz, slow and fast corners |
| `make pnr` | OpenROAD flow, outside CI |

The tools used are Verilator 5, slang, Yosys, OpenSTA and OpenROAD, with
Debian's `zlib1g-dev` for the model's CRC and `rumur` for `make model`.

## Measured results

Every figure below names the make target that printed it. Timing before
placement has no wire parasitics, so it is optimistic.

| Result | Value | Target | Make target |
|---|---|---|---|
| Top-level throughput, 64 pages (512 codewords) from the cell model at RBER 9.19e-4, output always ready | `s_rd_tready` never dropped; 512 of 512 codewords (100%) finished in `tkn_bfd` | never drops; at least 99.5% | `make test-top_throughput` |
| Bit-flipping success within 8 iterations, model, BSC RBER 1e-3, reset threshold table | 1,996 of 2,000 (99.80%), no wrong codeword | at least 99.5% | `make bf-rate` |
| RTL against the model | final bits, iterations and corrected bits equal on every codeword of the unit and top-level tests | every codeword | `make test` |
| Tests | 32 passed, 0 failed (7 unit, 2 model, 23 top-level) | | `make test` |
| Continuous integration | 44 passed, 0 failed in 988 s on 8 cores (lint 8, elab 3, test 32, mutants 1) | all pass | `.ci/run` |
| BF syndrome loop, slow corner | 7.798 ns slack, 24 cells deep (`bfd_syn_q` to `bfd_syn_q`); hold 0.219 ns at the fast corner | 0 ns or more | `make synth` |
| Worst setup slack, slow corner | 1.857 ns (`paddr` to `pslverr`); every unit positive, the lowest `tkn_rrs` at 4.601 ns | 0 ns or more | `make synth` |
| Standard-cell area | 1,949,553 um2 in 111,569 cells, plus 16 SRAM macros (1,540,266 um2) | | `make synth` |
| `TKN_SOFT=0` standard-cell area share | 1.0001 (the soft path is not built yet) | at most 0.40 | `make synth-soft0` |
| Declared on-chip RAM | 74,240 bits | at most 344,064 bits | `make synth` |
| Layout of `tkn_bfd` alone (43,830 cells) | setup slack 1.714 ns after placement, 0.523 ns after clock tree, -0.068 ns after global route; detailed route not finished | no negative slack | `make pnr` |
| Murphi models | 8 passed, 0 failed in 134 s | | `make model` |
| Mutants drawn so far (15 of 30) | 11 killed, 3 proved equivalent, 1 waived (M07) | every row killed or proved, at most two waived | `make mutants` |

Standard-cell area by unit from `make synth` (square micrometres, before
placement):

| Unit | Area | Cells | Flops |
|---|---|---|---|
| `tkn_bfd` | 637,624 | 44,402 | 3,289 |
| `tkn_reg` | 601,488 | 29,323 | 6,439 |
| `tkn_ing` | 257,914 | 14,169 | 2,571 |
| `tkn_rrs` | 196,939 | 9,281 | 2,059 |
| `tkn_out` | 157,776 | 8,551 | 1,295 |
| `tkn_cbm` | 97,525 | 5,815 | 733 |
| Total | 1,949,553 | 111,569 | 16,388 |

## On-chip RAM

Every array behind the RAM wrapper counts at its declared depth times width;
the IHP macros hold more. Only the hard slots exist in this release. The
architecture's planned arrays of the later units are listed in
`doc/architecture.rst`.

| Array | Unit | Organization | Declared bits | Macros | Macro bits |
|---|---|---|---|---|---|
| Hard slots | `tkn_cbm` | 4 x 145 x 128 | 74,240 | 16 x RM_IHPSG13_2P_256x32 | 131,072 |
| Total | | | 74,240 of 344,064 | | 131,072 |

Figures from `make synth`.

## Known issues

Each line is a feature not yet built, a target not yet met or measured, or a
weakness that a review or a probe found.

- The soft path is not built: `tkn_sfb`, `tkn_lsd` and `tkn_cnu` are absent,
  soft policies (`soft1` to `soft3`) complete every codeword as
  `UNCORRECTABLE` with the unsupported flag and `READS` 0, and the soft
  counters and `BIN_*` registers stay 0.
- The recovery ladder of `tkn_rrs` (tracking read, retry walk, valley search,
  soft sequence, 8 recovery contexts) is not built. Policy `auto` behaves like
  `hard`: a codeword that fails its first step completes `UNCORRECTABLE` or
  `CRC_MISMATCH`, and `RECOVERED` never occurs. `RR_SPLIT`, `PAGE_LEVELS`,
  `SOFT_DELTA`, the retry and LLR tables and `SCRATCH` hold their values but
  drive nothing, and `LEARNED_*` read 0.
- The tracking cache `tkn_rlt` is not built. `RLT_CFG`, `RLT_FLUSH`,
  `RLT_AGE` and `RLT_AGE_NOW` are accepted and do nothing.
- The write path `tkn_enc` is not built. Write descriptors complete every
  codeword as `UNCORRECTABLE` with the unsupported flag, `s_host_tready` is
  held low, the channel write stream stays idle and `HOST_ERR` is never set.
- Because of the three lines above, the `TKN_SOFT=0` and `TKN_RLT=0` builds
  hold the same logic as the default build apart from the `BUILD` register.
  Each is linted, elaborated and run by a smoke test, but the area ratio
  target cannot be measured yet.
- The accuracy target (fixed point against floating-point scaled min-sum,
  `make accuracy`) and the soft-iteration latency target need the soft path
  and are not measured.
- Area: to meet the 40% target the soft path must add at least 1.5 times the
  standard-cell area of the hard path. No budget for the soft path has been
  checked against a design yet.
- Coverage and formal proofs are not run; the requirements add them once
  every unit runs at the top level.
- The statistics counters count a completion when its record write is
  answered OKAY, not when `CQ_TAIL` publishes it, so the two differ while the
  completion ring is halted behind a failed record.
- `PREADY` is driven by the synchronized reset net, which also drives every
  reset pin; its timing depends on the reset tree.
- The APB read path is combinational from `paddr` to `prdata` through the
  register decode and the counter read mux.
- `top_slow_codewords` checks that `s_rd_tready` stays high through runs of
  up to three 8-iteration codewords. A run of eight drops it for 8 cycles,
  which is beyond the lag bound of the architecture; this is reported by the
  test and not judged.
- Only 15 of the 30 mutant rows are drawn. The share of `tkn_rrs` was not
  drawn because its unit test was failing at draw time; it passes now and its
  rows are still owed, as are those of the units not yet built. Mutant M07
  survives its test and is waived because its equivalence proof did not
  finish.
- `.ci/run` took 988 s on this 8-core machine (lint 29 s, elab 13 s, test
  372 s, the rest mutants, where one equivalence proof takes about 300 s and
  one mutant of `tkn_reg` runs 446 s before its test fails), above the aim of
  about ten minutes on 2 cores.
- The synthesized netlist has not been simulated, and the Icarus reset test
  from unknown state has not been run.
- Layout (`make pnr`) was run on `tkn_bfd` alone and had not finished
  detailed routing. After global route its worst setup slack was -0.068 ns,
  on the path from `cbm_bfd_start` through the load enable of the 1,920
  syndrome flops (about 14 buffer levels). Registering the start inside
  `tkn_bfd` and replicating the enable per syndrome row is the planned fix.
  No block with macros has been placed or routed.
- Before placement the hold check at the fast corner shows -0.186 ns from
  `tkn_bfd` decision registers into the slot macros, with ideal clocks; the
  layout flow repairs hold, and that repair is not yet confirmed on a block
  with macros.
