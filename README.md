# Coot-MXE

Coot-MXE is a 32 x 32 output-stationary matrix engine with its own command
sequencer, written in SystemVerilog. It runs INT8 x INT8, INT8 x INT4 and FP8
E4M3 x E4M3 matrix multiplication and implicit-GEMM convolution with exact
accumulation, fed from a 2 MiB scratchpad through two 256-bit read ports, and
writes requantized results through one 256-bit write port. Software drives it
through a 64-entry command ring and a 32-bit AXI4-Lite register slave.

```
 AXI4-Lite --> cmx_csr <--> cmx_seq --tile tokens--> cmx_agen_a --> cmx_rd_mux --> read port A
                  |             |  \                                 (descriptor reads share it)
                 irq            |   +--------------> cmx_agen_b --> cmx_rd_mux --> read port B
                                |
                                |   rsp A --> cmx_stage_a (mask, screen, transpose) --+
                                |   rsp B --> cmx_stage_b (slice, unpack, screen) ----+--> cmx_feed
                                |                                                          (launch, skew)
                                |                                                              |
                                +--tile tokens--> cmx_post <-- drain -- cmx_pe_array <--------+
                                                     |
                                                     +--> cmx_writer --> write port
```

## Features

- DIM x DIM array (DIM = 32, or 8 for the layout configuration, set by the
  `Dim` parameter of `cmx_top`); each PE has separate multiply, align and
  accumulate stages, a 54-bit exact accumulator, a NaN sticky bit and a
  shadow register, so one tile drains while the next computes.
- Command ring of 64 descriptors with head and tail doorbells, descriptor
  prefetch, fixed-latency validation of every field with a precedence order,
  per-command status table, interrupt causes and saturating counters.
- GEMM up to M, N = 4,096 and K = 65,536; implicit-GEMM convolution with
  kernels up to 7 x 7, stride and dilation 1 to 4 and padding 0 to 7.
- INT8, INT4 (packed B) and E4M3 inputs with an input screen that counts NaNs
  and subnormals and applies the NaN policy.
- Post-processing with per-channel INT32 bias, 16-bit scale, right shift with
  round-half-to-even, clamp bounds and saturating conversion to INT8, E4M3,
  BF16 or FP32 with saturation counts.
- Read errors suppress only the tiles they touch, abort returns to idle within
  a bounded time, and reset is synchronized on release.
- Control that reaches every PE, lane or byte lane is distributed through
  registered copies of bounded load, and the status table and the DIM 32 B
  row FIFO sit on ASAP7 register-file macros.

The external behaviour is specified in `doc/interface.rst`, the unit
contracts in `doc/microarchitecture.rst`, and the review findings with the
tests that cover them in `doc/design_review.rst`. Software uses
`sw/cmx_regs.h`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file list `cmx.f`, Verilator waivers `lint.vlt` |
| `dv/` | Testbench (`tb/`), tests (`tests/`), unit testbenches (`unit/`), C reference model (`model/`), NumPy and FP8 checkers (`py/`), formal harnesses (`formal/`) and their simulation checkers (`bind/`), netlist X check (`gls/`), coverage exclusions, mutant table |
| `doc/` | Specification, microarchitecture, design review |
| `syn/` | ASAP7 flow configuration, block configurations and constraints |
| `sw/` | Register header |
| `scripts/` | Mutant, coverage report, flow and layout report scripts |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with Yices and the ABC PDR engine, Python 3.11 with NumPy and ml-dtypes, and
for the implementation targets the OpenROAD flow with ASAP7 and Icarus
Verilog. `.ci/run` installs the Debian packages it needs when they are
missing (among them ccache, which serves the compiled C++ of unchanged
modules to the mutant builds) and the Python packages into a virtual
environment under `build/`.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the DIM 32 and DIM 8 builds |
| `make elab` | Yosys elaboration of both builds, failing on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches, model self-test, the top-level suite at DIM 8 and a DIM 32 subset with the utilization targets, all with coverage collection |
| `make coverage` | Line, branch and functional coverage merged from the `make test` runs |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | Deliberate one-line faults of `dv/mutants.tsv`, each on a copy, against its test |
| `make test-util` | The two utilization tests alone |
| `make synth` | ASAP7 synthesis and slow-corner timing of DIM 8 flat and DIM 32 bottom up (outside CI) |
| `make pnr` | Layout of every DIM 8 unit, with `cmx_pe` and `cmx_post_lane` hardened as blocks (outside CI) |
| `make gls`, `make xcheck` | The DIM 8 netlist of `make synth` in one top-level test in Verilator, and from X in Icarus (outside CI) |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make test`, `make coverage`, `make formal` and `make mutants`.

## Measured results

This is the release 1.0 candidate (`CHANGELOG.rst`). It is not signed off,
because the DIM 8 netlist fails the gate-level test and the layouts of
three units did not complete (Known issues). The block was built,
simulated and synthesized at DIM 32 and DIM 8, and laid out unit by unit at
DIM 8, with the results and the gaps given below.

The figures below were measured with the make target named in each row. The
CI figures come from one `.ci/run` on a clean clone of revision e00457f with
an empty HOME and `CI_JOBS=4`, on an eight-core machine that was running
layouts beside it. It took 49 minutes (97 CPU minutes) and passed every step
except one: in `make mutants` the equivalence proof of row 16 reached its
time limit, then 900 s, while it shared the machine with the mutant runs.
The RTL of that revision is the RTL of this release.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MAC utilization, two INT8 GEMMs M = N = 256, K = 1,024, DIM 32, stall-free | at least 90% | 99.70% | `make test` (`util`) |
| The same with 20% random read stalls | at least 70% | 79.27% | `make test` (`util_stall`) |
| Malformed descriptor, empty ring, doorbell to status | at most 16 cycles | 16 cycles | `make test` (`desc_budget`, `err_precedence`) |
| Malformed descriptor behind a running command | at most 16 cycles | at most 3 cycles | `make test` (`desc_budget`, `err_precedence`) |
| Abort to `ABORT_DONE` under traffic | at most 300 cycles | at most 14 cycles | `make test` (`abort_sweep`) |
| Top-level, unit and model tests | all pass | 135 passed, 0 failed | `make test` |
| Line coverage of the RTL (Verilator line points) | at least 90% | 442 of 445, 99.3% | `make coverage` |
| Branch coverage of the RTL | at least 90% | 477 of 478, 99.8% | `make coverage` |
| Functional cover points of the test plan | every bin | 168 of 168 bins | `make coverage` |
| Formal proofs | all pass | 8 passed, 0 failed | `make formal` |
| Deliberate test bugs (mutants) | every one caught, proved equivalent or waived | 24 caught, 3 proved equivalent, 2 waived, row 16 proof stopped at its limit in CI and passed alone (5 min) | `make mutants` |
| DIM 8 flat synthesis, slow corner, 400 MHz | no negative slack | 328,039 cells, 43,796 um2, worst slack +153.7 ps | `make synth` (revision dc6356f) |
| DIM 32 hierarchical synthesis, slow corner, 400 MHz | no negative slack | 3,070,384 cells, 389,813 um2, worst slack +556.6 ps | `make synth` (revision dc6356f) |
| DIM 8 netlist in the top-level test `gls_gemm` | pass | fails: no command retired (see Known issues) | `make gls` (netlist of revision dc6356f) |
| DIM 8 netlist from X, control outputs after reset | all known | all known for 64 cycles | `make xcheck` (netlist of revision dc6356f) |
| DIM 8 unit layouts, WC and BC | routed, no DRC violation, no negative setup or hold slack | passed for 10 of the 14 units (`cmx_agen_a`, `cmx_agen_b`, `cmx_rd_mux`, `cmx_csr`, `cmx_seq`, `cmx_desc_check`, `cmx_stage_b`, `cmx_feed`, `cmx_pe`, `cmx_writer`) and both hardened blocks. `cmx_stage_a`, `cmx_post`, `cmx_pe_array` and the stand-alone `cmx_post_lane` did not complete (Known issues). | `make pnr` (revisions in `syn/README.rst`) |

`make test-util` ran the two utilization tests alone on the same clone after
CI and gave 99.70% and 79.27% (2 passed, 0 failed). The RTL changed after
revision dc6356f in two places, the read port mux (a response with no read
open is dropped) and `cmx_feed` (launch is held for two cycles after a
flush). Synthesis, `make gls` and `make xcheck` were not rerun after these
changes. `syn/README.rst` gives the synthesis and layout figures in full,
and the formal proofs are listed in section 11 of
`doc/microarchitecture.rst`.

## Verification

The testbench (`dv/tb`) drives the ring and the registers, serves both read
ports from a scratchpad model with random stalls and injected read errors,
applies random write backpressure, and checks every status entry and every
written byte against the C reference model (`dv/model`) over DPI-C. Tests
start from random initial state with assertions on. The PE array (with its
drain under backpressure and flush), the post-processing lane, the RAM-backed
row FIFO and the status table have unit testbenches of their own
(`dv/unit`).

Every outcome that `doc/interface.rst` gives where requests meet on one
register, port or region has a directed test (`tests_spec_ctl.svh`,
`tests_spec_data.svh`), among them stray read responses, register reads in
the retire cycle, `ENABLE` writes around `ABORT_DONE`, slot rewrites, write
order and overlapping inputs. The `sweep_*` tests widen the random draws to
long K, large M and N, wide convolution kernels, random read faults, aborts
in the drain, random resets, `ENABLE` pauses and AXI4-Lite response
backpressure.

Two independent checkers then read the trace of each run. NumPy
(`dv/py/check_int.py`) recomputes the commands with integer inputs and an
INT8 output. Exact rationals rounded once (`dv/py/check_fp8.py`, with
ml-dtypes decoding E4M3) recompute the commands with E4M3 inputs or a float
output. Both take only the commands that the model and the engine retire as
`OK`, so the results of `READ_ERROR` commands are compared with the model
alone. Every test declares how many commands each checker must find by
calling `declare_checked(int_commands, fp8_commands)` once, which appends
one line to the trace when the test finishes. A run fails when a checker
finds fewer commands than declared, or when the trace holds no declaration
or more than one. Random tests count the commands they stage, and tests that
abort declare only the commands that must complete.

Every `make test` run writes its own Verilator coverage file, and
`make coverage` merges them (`scripts/coverage_report.py`). Line and branch
figures count Verilator's line and branch points in `rtl/`, with the
exclusions and their reasons in `dv/coverage_waivers.txt`. The functional
cover points of the test plan sit in `dv/tb/tb_coverage.sv`. The report names
every unhit point and fails on an unhit bin or on lines or branches below
90%.

`make formal` proves, at small sizes and for the writer and drain properties
only up to a stated depth, that `cmx_fifo` and `cmx_rd_mux` lose,
duplicate and reorder nothing, that the sequencer retires every accepted
command once with one status entry and presents no request after
`ABORT_DONE`, that `ABORT_DONE` follows an abort within a bound, that each
saturating counter stops at its maximum, that the writer writes only the
valid rows and bytes of clean tiles at their own addresses, and that the
drain credit never lets a capture overwrite a shadow being drained, and
that no wavefront reaches the array before the PEs have taken a flush. Each
property is also a concurrent assertion, in `dv/bind` or, for the flush gap,
at the end of `cmx_feed`, which every simulation build compiles.

The mutant table `dv/mutants.tsv` holds 30 deliberate test bugs, one line
each, drawn across the units. `make mutants` applies each to a copy and runs
its test, and the equivalence proof of a surviving row marked equivalent
(`dv/mutants_eqy`) runs in the same slot. In the CI run 24 were caught by a
test, rows 1, 2 and 7 were proved equivalent, and rows 8 and 24 are waived
with the reason given in the table. The proof of row 16 stopped at its limit
of 900 s in that run and passed in 5 minutes when run alone on the same
clone (`scripts/mutants_prove.sh 16`). The limit is now 1,800 s, and
`.ci/run` was not rerun after that change.

## Known issues

| Item | Reason |
| --- | --- |
| Layout of `cmx_stage_a` | Not routed after two runs. The second completed placement and CTS and was stopped by the kernel for memory (10.3 GB) at 80% of the first detailed-routing iteration, with 6,878 violations and rising (`syn/README.rst` section 6.5). |
| Layout of `cmx_post` | Not routed after three runs. The first two failed hold after CTS by up to 567 ps with port delays from the ideal clock edge. The third, with port delays from a register of the unit, repaired hold and routed globally, and its detailed routing was stopped twice by the kernel for memory at 11.9 GB and 13.6 GB. |
| Layout of `cmx_pe_array` | Not routed. The first two runs failed hold after CTS (by up to 1,219.7 ps with port delays from the ideal clock edge, then by up to 487.6 ps at the PE `flush` pins with CTS ignoring the insertion delay of the PE blocks) and stopped at the hold buffer limit. The third, with both fixed, repaired hold in CTS with 350 buffers, routed globally, and was stopped at 70% of its first detailed-routing iteration (1,991 violations, 15.0 GB) to free memory for the gate-level investigation, as it could not finish in the time left. |
| Stand-alone layout of `cmx_post_lane` | Stopped in detailed routing to leave memory for `cmx_pe_array`. The module passed as the hardened block of `cmx_post`. |
| Layout of DIM 32 and of `cmx_top` | Neither is placed or routed, so the slack of the distributed control after buffering is known from synthesis only |
| Layouts and port delays | The unit layouts of revision dc6356f took the port delays of the SDC from the ideal clock edge. Later layouts take them from the clock at a register of the unit, which models neighbouring units on the same balanced clock tree (`syn/README.rst` section 3). The RTL of `cmx_feed` changed after dc6356f and its layout was not rerun. `cmx_rd_mux` was laid out again after its change. |
| Synthesis revision | `make synth` ran on revision dc6356f. The two RTL changes after it (read port mux, feed launch hold) were not synthesized. |
| `make gls` | `make gls` builds the DIM 8 netlist model (30 minutes, 8.0 GB) and `gls_gemm` fails. Under `make gls` it was stopped by the 1,200 s wall-clock limit without a result, and run directly with `+max_cycles=3000` it stopped at the cycle watchdog with no command retired, where the RTL finishes in 409 cycles. On the same model the register test `regs` passes, and `doorbell` and `gemm_single` stop at the watchdog too. A plain Verilog testbench written by hand for this (not kept in the repository) rings the doorbell on a malformed descriptor and answers the read. On the same netlist, Icarus reads the descriptor, reports `CMD_ERROR` and retires it within 15 cycles, as the RTL does, while the Verilator model (built like `make gls`) reads the descriptor and then stays busy, from any initial state. Two flop cells of the netlist behave correctly alone in Verilator, with and without the changes of the `make gls` copies. The failure therefore lies most likely in the Verilator model of the netlist, not in the design, but its cause has not been found and a hang of the synthesized design is not ruled out. `make xcheck` on the same netlist passes. |
| Register-file write mask | `wmask_in` of the macros is taken as active high and tied to all ones. Neither the liberty nor the LEF view of the platform states its polarity, and the platform Verilog of `fakeregfile_32x46` never reads it. |
| Controls not bounded by construction | The writer's input-stage load (`take_row`) and row load, and the parameter set select of `cmx_post`, reach their loads through the buffering of synthesis. They time with margin at DIM 32. |
| Bounded proofs | The writer proof is bounded at 12 cycles and the drain credit proof at 30. The abort bound proof assumes a port drain time of 90 cycles that is argued, not proved. The writer proof checks the address formula and its operands, and containment in the output region is checked in simulation only. |
| Unhit coverage points | A per-command saturation count reaching 2^32 (`cmx_post`) is not reachable in simulation and is covered by the counter proof. Two `default` arms of sequencer state cases and the same-cycle read and write arm of the register-file model are not reached. |
| Coverage sampling | Read-error positions are classified for GEMM tiles only. The status-table read that meets a status write in one cycle is reached only by the unit test `tb_cmx_csr_table`. |
| Review finding covered in part | Finding 11 (counter saturation) is covered by the counter proof and assertions, as no simulation reaches 2^32 events. |
| Random ranges | The random generators draw GEMM sizes up to 3 x DIM and K up to 200, and CONV dilation up to 2. Long K, large M and N, wide kernels with dilation, random read faults, aborts in the drain and random resets are reached by the `sweep_*` tests, and in-place GEMM and regions at the scratchpad end by directed tests only. A sweep of 1,744 further seeds of the random tests ran at DIM 8 only and found no failure. |
| Checker declarations | Tests that abort or reset declare the commands that must complete, so their checker counts are lower bounds |
| Mutant rows 8 and 24 | Waived as equivalent without a proof (reasons in `dv/mutants.tsv`). Row 4 keeps its fault on a line whose signal name changed after the draw. |
| CI time | `.ci/run` took 49 minutes with `CI_JOBS=4` on an eight-core machine that was running layouts beside it (97 CPU minutes), against an aim of half an hour, and failed at the row 16 proof limit (see Verification). It was not timed on a two-core machine. `make mutants` alone took 20 minutes with two mutants at a time. |
