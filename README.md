# Coot-MXE

Coot-MXE is a 32 x 32 output-stationary matrix engine with its own command
sequencer, written in SystemVerilog. It runs INT8 x INT8, INT8 x INT4 and FP8
E4M3 x E4M3 matrix multiplication and implicit-GEMM convolution with exact
accumulation, fed from a 2 MiB scratchpad through two 256-bit read ports, and
writes requantized results through one 256-bit write port. Software drives it
through a 64-entry command ring and a 32-bit AXI4-Lite register slave.

The repository also holds the companion vector unit, `cmx_vec_top`, a block
of its own that runs row-wise softmax, LayerNorm and RMSNorm over FP32, BF16
or E4M3 rows in the same scratchpad. It has the same ports, the same ring,
registers and status table, and shares the matrix engine's common modules.
Both blocks are described below, the matrix engine first.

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

```
 AXI4-Lite --> cmx_csr <--> cmx_vec_seq --row jobs--> cmx_vec_agen A --> cmx_rd_mux --> read port A
                  |        (cmx_cmd_ring)  \                        (descriptor reads share it)
                 irq            |           +--row jobs, parameter load--> cmx_vec_agen B --> read port B
                                |
   rsp A --> response FIFO --> cmx_vec_unpack --> cmx_vec_stats --> cmx_vec_rowmath --statistics FIFO--+
   rsp B --> response FIFO --> cmx_vec_unpack --+--> cmx_vec_params (gamma, beta)                     |
                                                +--> cmx_vec_out (16 lanes, output buffer) <-----------+
                                                        |
                                                        +--> cmx_vec_writer --> write port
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

Vector unit (`cmx_vec_top`):

- SOFTMAX with a base-2 scale and an optional causal mask with a signed
  offset, LAYERNORM with gamma and beta, and RMSNORM with gamma, over rows
  of up to 65,536 elements (8,192 for the norms) and up to 65,536 rows.
- Every pairing of FP32, BF16 and E4M3 input and output, with round to
  nearest even and saturation counts at the output.
- An internal float with the FP32 significand and a 10-bit exponent after
  the input decode, so no finite input overflows or flushes before the
  output. exp2, reciprocal and reciprocal square root are specified bit for
  bit, and the row sums are exact scaled accumulators, so a reference model
  reproduces every result.
- Two passes per row: statistics on read port A with an online running
  maximum, output on read port B up to 64 rows behind, 32-beat response
  FIFOs with credit on pop, and an output buffer with a credit per entry.
- Both NaN policies, read-error suppression per row, in-place operation with
  an equal or narrower output, abort and reset as in the matrix engine.
- Its own `ID`, `CONFIG` and empty-row counter, and the register header
  `sw/cmx_vec_regs.h`.

The external behaviour is specified in `doc/interface.rst`, the unit
contracts in `doc/microarchitecture.rst`, and the review findings with the
tests that cover them in `doc/design_review.rst`. Software uses
`sw/cmx_regs.h`. The vector unit is specified in `doc/vec_interface.rst`
and its units in `doc/vec_microarchitecture.rst`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `cmx.f` (matrix engine) and `cmx_vec.f` (vector unit), Verilator waivers `lint.vlt` |
| `dv/` | Testbench (`tb/`), tests (`tests/`), unit testbenches (`unit/`), C reference model (`model/`), NumPy and FP8 checkers (`py/`), formal harnesses (`formal/`) and their simulation checkers (`bind/`), netlist X check (`gls/`), coverage exclusions, mutant table |
| `doc/` | Specification, microarchitecture, design review |
| `syn/` | ASAP7 flow configuration, block configurations and constraints |
| `sw/` | Register header |
| `scripts/` | Mutant, coverage report, flow and layout report scripts |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with Yices, Bitwuzla and the ABC PDR engine, Python 3.11 with NumPy and
ml-dtypes, and for the implementation targets the OpenROAD flow with ASAP7
and Icarus Verilog. `.ci/run` installs the Debian packages it needs when they are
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
| `make gls`, `make xcheck` | The DIM 8 and vector unit netlists of `make synth` in one top-level test each in Verilator, and from X in Icarus (outside CI) |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make test`, `make coverage`, `make formal` and `make mutants`.

## Measured results

The matrix engine is at release 1.0 (`CHANGELOG.rst`). Since then its
transpose buffer was rebuilt, its ring, retirement and abort logic moved
into a module it shares with the vector unit, an abort withdraws the
reads that the ports have not yet accepted, and its layout constraints
were changed to hold budgets that compose across unit boundaries. The
vector unit is new: every unit is in RTL and runs in the top-level tests,
its targets are measured, and its synthesis meets 400 MHz. Its coverage
and layout are not done yet, and only part of its formal proofs is
(Known issues).

The figures below were measured with the make target named in each row.
The CI figures come from `.ci/run` on a clean clone of revision aced092
with an empty HOME and `CI_JOBS=4`, on an eight-core machine that was
routing three layouts beside it. It passed lint, elab, test, coverage,
formal and mutants in 34 minutes (142 CPU minutes), from an empty build
folder. The commits after that revision change documents, and move the
bodies of the abort read tests of both blocks into one shared file, whose
four tests gave the same results as in that run.

Matrix engine:

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MAC utilization, two INT8 GEMMs M = N = 256, K = 1,024, DIM 32, stall-free | at least 90% | 99.70% | `make test` (`util`) |
| The same with 20% random read stalls | at least 70% | 79.27% | `make test` (`util_stall`) |
| Malformed descriptor, empty ring, doorbell to status | at most 16 cycles | 16 cycles | `make test` (`desc_budget`, `err_precedence`) |
| Malformed descriptor behind a running command | at most 16 cycles | at most 3 cycles | `make test` (`desc_budget`, `err_precedence`) |
| Abort to `ABORT_DONE` under traffic | at most 300 cycles | at most 14 cycles | `make test` (`abort_sweep`) |
| Line coverage of the RTL (Verilator line points) | at least 90% | 445 of 448, 99.3% | `make coverage` |
| Branch coverage of the RTL | at least 90% | 477 of 478, 99.8% | `make coverage` |
| Functional cover points of the test plan | every bin | 168 of 168 bins | `make coverage` |
| Formal proofs | all pass | 8 passed, 0 failed | `make formal` |
| DIM 8 flat synthesis, slow corner, 400 MHz | no negative slack | 330,052 cells, 43,830 um2, worst slack +183.1 ps | `make synth` (revision b43ee31) |
| DIM 32 hierarchical synthesis, slow corner, 400 MHz | no negative slack | 3,074,505 cells, 390,456 um2, worst slack +556.6 ps | `make synth` (revision b43ee31) |
| DIM 8 netlist in the top-level test `gls_gemm` | pass | pass, 3 commands retired in 409 cycles, as in the RTL | `make gls` (netlist of revision b43ee31) |
| DIM 8 netlist from X, control outputs after reset | all known | all known for 64 cycles | `make xcheck` (netlist of revision b43ee31) |
| DIM 8 unit layouts under the composing hold budget, WC and BC | routed, no DRC violation, no negative setup or hold slack | all 16 units and blocks pass, among them `cmx_stage_a` and `cmx_pe_array` | `make pnr` (`syn/README.rst` section 6.2, with the revision of each unit) |

Vector unit (rates are elements over 16 per cycle, from the first doorbell
to the acceptance of the last write):

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| SOFTMAX BF16, R = 64, L = 4,096, stall-free | at least 90% | 97.77% | `make test` (`vec_rate_long`) |
| The same with 20% random read stalls | at least 70% | 77.96% | `make test` (`vec_rate_long_stall`) |
| SOFTMAX BF16, R = 1,024, L = 256, stall-free | at least 90% | 99.19% | `make test` (`vec_rate_mid`) |
| The same with 20% random read stalls | at least 70% | 78.99% | `make test` (`vec_rate_mid_stall`) |
| LAYERNORM BF16 with gamma and beta, R = 256 (four commands of 64 rows), L = 4,096, stall-free | at least 90% | 96.61% | `make test` (`vec_rate_norm`) |
| The same with 20% random read stalls | at least 70% | 77.09% | `make test` (`vec_rate_norm_stall`) |
| SOFTMAX BF16, R = 4,096, L = 16, stall-free and with stalls | reported only | 87.99%, 76.69% | `make test` (`vec_rate_short`, `vec_rate_short_stall`) |
| Malformed descriptor, empty ring, doorbell to status | at most 16 cycles | 16 cycles | `make test` (`vec_desc_budget`) |
| Malformed descriptor behind a running command, 20% stalls | at most 16 cycles | at most 3 cycles | `make test` (`vec_desc_budget`) |
| Abort to `ABORT_DONE` under traffic, no write after it | at most 300 cycles | at most 37 cycles | `make test` (`vec_abort_traffic`, `vec_abort_points`) |
| Hierarchical synthesis of `cmx_vec_top`, slow corner, 400 MHz | no negative slack | 1,248,942 cells, 181,014 um2, worst slack +756.4 ps, largest fanout 2,698 (`rst_n_sync`) | `make synth` (revision b43ee31) |
| Vector unit netlists in the top-level test `gls_vec` | pass | pass, 5 commands retired in 680 cycles, as in the RTL | `make gls` (netlists of revision b43ee31) |
| Vector unit netlist from X, control outputs after reset | all known | all known for 64 cycles | `make xcheck` (netlists of revision b43ee31) |

Both blocks:

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Top-level, unit and model tests of both blocks | all pass | 203 passed, 0 failed | `make test` |
| Deliberate test bugs (mutants), 30 per block | every one caught, proved equivalent or waived | matrix engine: 24 caught, 4 proved equivalent (rows 1, 2, 16, 31), 2 waived; vector unit: 22 caught, 6 proved equivalent (rows 45, 47, 56, 58, 63, 64), 2 waived | `make mutants` |

`syn/README.rst` gives the synthesis, layout and gate-level figures in
full, and the formal proofs are listed in section 11 of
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

`make formal` runs the proofs at small sizes, those of the writer and the
drain only up to a stated depth. They show that `cmx_fifo` and `cmx_rd_mux`
lose, duplicate and reorder nothing, and that the sequencer retires every
accepted command once with one status entry, presents no request after
`ABORT_DONE` and reaches `ABORT_DONE` within a bound after an abort. Each
saturating counter stops at its maximum. The writer writes only the valid
rows and bytes of clean tiles at their own addresses, the drain credit
never lets a capture overwrite a shadow being drained, and no wavefront
reaches the array before the PEs have taken a flush. Each property is also
a concurrent assertion, in `dv/bind` or, for the flush gap, at the end of
`cmx_feed`, which every simulation build compiles.

For the vector unit, `make formal` proves without a bound that every write
lies in a row of the command's Y region with strobes on exactly that row's
bytes, across suppressed rows, dropped beats, aborts and back-to-back
commands, and that the read credits and the output buffer credits never
overrun or leak and are all back after a flush. Section 6 of
`doc/vec_microarchitecture.rst` lists the sizes and assumptions, and the
checkers `dv/bind/cmx_vec_*_sva.sv` carry the same properties into every
vector simulation build.

The vector unit's testbench (`dv/tb/tb_vec_top.sv`) shares the scratchpad
port models, the register and ring driver (`dv/tb/tb_ring_env.svh`) and the
scratchpad images of the C side (`dv/model/cmx_spad.c`) with the matrix
engine. Its tests (`dv/tests/tests_vec_*.svh`) run every operation in every
format pairing, both NaN policies, masks, in-place commands, the corners of
its design review, read errors on either port, write backpressure,
aborts, resets in mid-traffic with an access in the first cycle after, and
the rate targets. Every status entry and written byte is checked against the
vector model (`dv/model/cmx_vec_model.c`, written from
`doc/vec_interface.rst`), and `dv/py/check_vec.py` recomputes every result
of the commands retired `OK` in float64, with ml-dtypes for BF16 and E4M3,
against the error bounds of section 7.13 of that document. The arithmetic
units, the statistics path and the output path have unit testbenches of
their own, each against its own reference.

The mutant table `dv/mutants.tsv` holds 30 deliberate test bugs for each
block, one line each, drawn across the units of the block by
`scripts/mutants_draw.sh`. `make mutants` applies each to a copy and runs
its test, and the equivalence proof of a surviving row marked equivalent
(`dv/mutants_eqy`) runs in the same slot. Rows 3, 7, 10 and 11 left the
table when the ring logic moved into `cmx_cmd_ring`, because their lines
were gone, and four matrix rows were drawn in their place. The table gives
the test that catches each row, the proof, or the reason for a waiver
(rows 8 and 24 of the matrix engine, rows 59 and 60 of the vector unit).

## Known issues

| Item | Reason |
| --- | --- |
| Layout of DIM 32 and of `cmx_top` | Not laid out. `cmx_top` is about 330,000 cells at DIM 8, past what the flow routes here, so layout runs unit by unit, and the reset synchronizer and the glue of `cmx_top` are in no unit run. The slack of the distributed control after buffering is known from synthesis only. |
| Router memory | The detailed router of `cmx_post` peaked at 16.3 GB on two cores, that of `cmx_stage_a` at 12.2 GB and that of `cmx_pe_array` at 10.4 GB (`make pnr`, `syn/README.rst` sections 6.2 and 6.5), so the layout of `cmx_post` needs a host with more than 16 GB of free memory. |
| Layout run folders | The run folders of the layouts on revisions 93ab6b4 and 3dbfc3c were not kept, so their figures come from the report printed at the end of each run, and the area of `cmx_pe_array` was not recorded (`syn/README.rst` section 6.2). |
| Abort checks that restate | The halt assertions of `cmx_agen_a`, `cmx_agen_b` and `cmx_cmd_ring` restate the assignments they guard. The bound on reads after an abort is carried by the bind checker `dv/bind/cmx_abort_reads_sva.sv` and the testbench. In `vec_abort_last_write` the check that no request follows `ABORT_DONE` starts at the register read that shows it, not in cycle A. |
| Flip-flop models of `make gls` | The gate-level tests run the ASAP7 flip-flops as behavioural models (`dv/gls/asap7_seq.v`), because Verilator 5.052 runs the vendor UDP tables so that one clock edge can pass a value through two flops in series. The models follow the cell function but leave out X values, timing checks and the release of one asynchronous input while the other is low (every such flop of the netlist ties one of them). `make xcheck` runs the vendor flip-flops in Icarus. |
| Vector X check memory | The Icarus compile of the whole vector netlist for `make xcheck` peaked at 11.2 GiB, close to the 12 GiB limit of `GLS_VMEM_KB`, and was stopped once when a layout beside it left less than 3 GB free. `XCHECK_VEC_LANES=unknown` checks the top netlist with every lane output unknown in about 3 GiB (`syn/README.rst` section 5.1). |
| Flush gap in simulation | No test offers a wavefront column within three cycles of a flush, so the launch hold of `cmx_feed` is checked by the bounded drain proof, and its concurrent assertion never meets the case it guards in simulation. |
| Register-file write mask | `wmask_in` of the macros is taken as active high and tied to all ones. Neither the liberty nor the LEF view of the platform states its polarity, and the platform Verilog of `fakeregfile_32x46` never reads it. |
| Controls not bounded by construction | The writer's input-stage load (`take_row`) and row load, and the parameter set select of `cmx_post`, reach their loads through the buffering of synthesis. They time with margin at DIM 32. |
| Bounded proofs | The writer proof is bounded at 12 cycles and the drain credit proof at 30. The abort bound proof assumes a port drain time of 90 cycles that is argued, not proved. The writer proof checks the address formula and its operands, and containment in the output region is checked in simulation only. |
| Unhit coverage points | A per-command saturation count reaching 2^32 (`cmx_post`) is not reachable in simulation and is covered by the counter proof. Two `default` arms of the state cases of `cmx_cmd_ring` and the same-cycle read and write arm of the register-file model are not reached. |
| Coverage sampling | Read-error positions are classified for GEMM tiles only. The status-table read that meets a status write in one cycle is reached only by the unit test `tb_cmx_csr_table`. |
| Review finding covered in part | Finding 11 (counter saturation) is covered by the counter proof and assertions, as no simulation reaches 2^32 events. |
| Random ranges | The random generators draw GEMM sizes up to 3 x DIM and K up to 200, and CONV dilation up to 2. Long K, large M and N, wide kernels with dilation, random read faults, aborts in the drain and random resets are reached by the `sweep_*` tests, and in-place GEMM and regions at the scratchpad end by directed tests only. A sweep of 1,744 further seeds of the random tests ran at DIM 8 only, on the revision that added the `sweep_*` tests, and found no failure. Through the seeded result targets of `dv/tests.mk` (`results/<test>.<seed>.res`), 2,940 further runs of the abort, reset, random and backpressure tests of both blocks at DIM 8 (seeds from 1001, read latencies of 1, 4 and 20 cycles) found no failure on revision c8e757c. |
| Checker declarations | Tests that abort or reset declare the commands that must complete, so their checker counts are lower bounds |
| Mutant waivers | Rows 8 and 24 (matrix engine) and 59 and 60 (vector unit) are waived as equivalent without a proof, with the reasons in `dv/mutants.tsv`. Rows 31, 45, 47, 56, 58, 63 and 64 are proved equivalent only under stated assumptions on the inputs of their module or on the arithmetic units it contains (`dv/mutants_eqy/README.rst`). Row 4 keeps its fault on a line whose signal name changed after the draw, and row 38 on a line that moved with the counts block of the vector writer. |
| CI time | `.ci/run` of revision aced092 took 34 minutes with `CI_JOBS=4` (142 CPU minutes) on an eight-core machine that was routing layouts beside it, against an aim of half an hour. On a two-core machine that is about 70 minutes or more, inside the 120-minute limit only if the CPU minutes hold. It was not timed there. |
| Vector unit coverage and formal | Coverage is not measured yet. `make coverage` gives the matrix engine's figures and says that the vector unit is not measured. `make formal` proves the Y region of the writer and both credit loops at small sizes, and has no vector unit proof of rows finished in order and once or of progress within a bound. |
| Vector read credit sizes | The read credit proof of port A, which shares its mux with the descriptor reads, runs with 4 credits and a response FIFO of 4 beats, and port B is proved at 4 and at the product sizes of 32. Nothing checks at elaboration that `rsp_depth` is at least `rd_outstanding`, and a smaller response FIFO overflows. |
| Vector unit layout | Not laid out. Its synthesis is hierarchical, with the statistics and output lanes (about 30,000 cells each, 16 of each) mapped once as black boxes. The broadcast registers of `cmx_vec_out` (`scale_q`, `factor_q`, `offset_q`) drive up to 144 pins each and carry the worst path of the synthesis. |
| Vector unit area | Every statistics lane and every output lane has its own exp2 unit, 32 in all, about 530,000 cells, since each lane takes one element a cycle. |
| Vector unit numerics | For SOFTMAX inputs near the top of the FP32 range, rounding t = c x to 24 bits can move a weight by a large factor, so the error bound of `doc/vec_interface.rst` section 7.13 is met but says little there. |
| Random ranges of the vector unit | The random vector tests run on three seeds each (`vec_rand`, `vec_rand_stall`); no wider seed sweep was run. |
