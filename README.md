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

The external behaviour is specified in `doc/interface.rst`, the unit
contracts in `doc/microarchitecture.rst`, and the review findings with the
tests that cover them in `doc/design_review.rst`. Software uses
`sw/cmx_regs.h`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file list `cmx.f`, Verilator waivers `lint.vlt` |
| `dv/` | Testbench (`tb/`), tests (`tests/`), unit testbenches (`unit/`), C reference model (`model/`), NumPy and FP8 checkers (`py/`), mutant table |
| `doc/` | Specification, microarchitecture, design review |
| `syn/` | ASAP7 flow configuration and constraints |
| `sw/` | Register header |
| `scripts/` | Mutant and flow scripts |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11
with NumPy, and for `make synth` and `make pnr` the OpenROAD flow with ASAP7.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the DIM 32 and DIM 8 builds |
| `make elab` | Yosys elaboration of both builds, failing on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches, model self-test and the top-level suite at DIM 8 and a DIM 32 subset |
| `make test-util` | Utilization targets at DIM 32 |
| `make mutants` | Deliberate one-line faults of `dv/mutants.tsv`, each on a copy, against its test |
| `make synth`, `make pnr` | ASAP7 synthesis and timing (DIM 8 flat, DIM 32 hierarchical), and layout of `cmx_pe` and `cmx_post_lane` (outside CI) |

The test command is `make test`. CI runs `.ci/run`.

## Measured results

The figures below were measured with the make target named in each row.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MAC utilization, two INT8 GEMMs M = N = 256, K = 1,024, DIM 32, stall-free | at least 90% | 99.70% | `make test-util` (`util`) |
| The same with 20% random read stalls | at least 70% | 79.27% | `make test-util` (`util_stall`) |
| Malformed descriptor, empty ring, doorbell to status | at most 16 cycles | 16 cycles | `make test` (`desc_budget`, `err_precedence`) |
| Malformed descriptor behind a running command | at most 16 cycles | at most 3 cycles | `make test` (`desc_budget`, `err_precedence`) |
| Abort to `ABORT_DONE` under traffic | at most 300 cycles | at most 14 cycles | `make test` (`abort_sweep`) |
| Top-level, unit and model tests | all pass | 95 passed, 0 failed | `make test` |
| DIM 8 synthesis, slow corner, 400 MHz | no negative slack | 364,871 cells, 48,317 um2, worst slack +266.5 ps | `make synth` |
| DIM 32 hierarchical synthesis, slow corner, 400 MHz | no negative slack | 3,083,825 cells, 390,604 um2, worst slack -28,234 ps (unbuffered broadcast nets) | `make synth` |
| `cmx_pe` layout, WC and BC | routed, no DRC, no negative slack | 2,591 cells, setup +1,056 ps, hold +25.9 ps | `make pnr` |
| `cmx_post_lane` layout, WC and BC | routed, no DRC, no negative slack | 12,275 cells, setup +444.7 ps, hold +34.4 ps | `make pnr` |

`syn/README.rst` gives the synthesis and layout figures in full.

## Verification

The testbench (`dv/tb`) drives the ring and the registers, serves both read
ports from a scratchpad model with random stalls and injected read errors,
applies random write backpressure, and checks every status entry and every
written byte against the C reference model (`dv/model`) over DPI-C. Tests
start from random initial state with assertions on. The PE array and the
post-processing lane have unit testbenches of their own (`dv/unit`).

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

The mutant table `dv/mutants.tsv` holds 30 deliberate test bugs, one line
each, drawn across the units. `make mutants` applies each to a copy and runs
its test: 24 are caught by a test, 4 are proved equivalent to the design
(`dv/mutants_eqy`), and 2 are waived with the reason given in the table.

## Known issues

| Item | Reason |
| --- | --- |
| DIM 32 at 400 MHz | Not met yet. Hierarchical synthesis of DIM 32 (`make synth`) shows the per-row broadcast registers of `cmx_pe_array` (flush, input format, drain shift) merged into single flops that drive all 1,024 PEs, which fails setup before buffering. The RTL fix is not made yet. A flat DIM 32 run was stopped after 60 minutes. |
| Layout of the other units | `make pnr` lays out `cmx_pe` and `cmx_post_lane` only. DIM 8 is about 365,000 cells, past what the flow routes here, and the other units are not laid out yet. |
| Gate-level netlist simulation | No synthesized netlist has been simulated |
| Coverage and formal targets | Not built yet |
| X check of the netlist in Icarus | Not run yet |
| Counter saturation at 2^32 | Checked by assertions only, because no test reaches 2^32 events |
| Mutant rows 8 and 24 | Waived as equivalent without a proof (reasons in `dv/mutants.tsv`) |
