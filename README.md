# Coot-MXE

Coot-MXE is a matrix engine and a companion vector unit for an edge
inference SoC, written in SystemVerilog for one 400 MHz clock. Each block is
usable alone. Both are driven through a 64-entry command ring in a 2 MiB
scratchpad and a 32-bit AXI4-Lite register slave, read through two 256-bit
read ports and write through one 256-bit write port with byte strobes.

The matrix engine (`cmx_top`) is a 32 x 32 output-stationary array that runs
INT8 x INT8, INT8 x INT4 and FP8 E4M3 x E4M3 matrix multiplication and
implicit-GEMM convolution with exact accumulation, and writes requantized
results.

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

The vector unit (`cmx_vec_top`) runs row-wise softmax with online maximum
tracking, LayerNorm and RMSNorm over FP32, BF16 or E4M3 rows in the same
scratchpad. It shares the ring, register, status, read multiplexer, FIFO
and RAM modules of the matrix engine.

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

Matrix engine:

- DIM x DIM array (DIM = 32, or 8 for the layout configuration) with
  separate multiply, align and accumulate stages, a 54-bit exact
  accumulator, a NaN sticky bit and a shadow register per PE.
- GEMM up to M, N = 4,096 and K = 65,536, and implicit-GEMM convolution
  with kernels up to 7 x 7, stride and dilation 1 to 4 and padding 0 to 7.
- INT8, packed INT4 and E4M3 inputs, with an input screen that counts NaNs
  and subnormals and applies the NaN policy.
- Per-channel INT32 bias, 16-bit scale, right shift with round-half-to-even,
  clamp bounds and saturating conversion to INT8, E4M3, BF16 or FP32.

Vector unit:

- SOFTMAX with a base-2 scale and an optional causal mask, LAYERNORM with
  gamma and beta, and RMSNORM with gamma, over rows of up to 65,536
  elements (8,192 for the norms) and up to 65,536 rows.
- Every pairing of FP32, BF16 and E4M3 input and output, with an internal
  float of 10 exponent bits after the input decode, exp2, reciprocal and
  reciprocal square root specified bit for bit, and exact scaled row sums.
- Two passes per row, the output pass up to 64 rows behind the statistics
  pass, with response FIFOs and an output buffer under credit.

Both blocks:

- Descriptor prefetch and fixed-latency validation of every field, a
  per-command status table, interrupt causes and saturating counters.
- Read errors suppress only the results they touch, an abort returns to
  idle within a bounded time with no write after it, and reset is
  synchronized on release.
- Register headers `sw/cmx_regs.h` and `sw/cmx_vec_regs.h`.

The matrix engine is specified in `doc/interface.rst` and
`doc/microarchitecture.rst`, the vector unit in `doc/vec_interface.rst` and
`doc/vec_microarchitecture.rst`. `doc/design_review.rst` gives the review
findings with the tests that cover them, `doc/verification.rst` the
testbench, checkers, coverage, proofs and mutants, and `syn/README.rst` the
synthesis, layout and gate-level runs in full.

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with Yices, Bitwuzla and the ABC PDR engine, and Python 3.11 with NumPy and
ml-dtypes. The implementation targets also need the OpenROAD flow with
ASAP7 (`FLOW_HOME`) and Icarus Verilog.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the DIM 32, DIM 8 and vector unit builds |
| `make elab` | Yosys elaboration, failing on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches, model self-tests and the top-level suites of both blocks, with coverage collection |
| `make coverage` | Line, branch and functional coverage merged from the `make test` runs |
| `make formal` | SymbiYosys proofs of both blocks at small sizes |
| `make mutants` | Deliberate one-line test bugs of `dv/mutants.tsv`, each on a copy, against its test |
| `make synth` | ASAP7 synthesis and slow-corner timing of both blocks (outside CI) |
| `make pnr` | Unit-by-unit layout of both blocks (outside CI) |
| `make gls`, `make xcheck` | The synthesized netlists of both blocks in one top-level test each, and from X in Icarus (outside CI) |

The test command is `make test`. CI runs `.ci/run`, which installs the
Debian and Python packages it uses and calls `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants`.

## Measured results

The matrix engine is at release 1.0, and release 1.1 of both blocks
(`CHANGELOG.rst`) waits for the layouts listed in the known issues. Each
figure below names the make target and the revision it was measured on.
The figures of `make test`, `make coverage`, `make formal` and
`make mutants` come from one `.ci/run` on a clean clone of revision 976eb18
with an empty HOME and `CI_JOBS=4`, which passed in 31 minutes (121 CPU
minutes). The commits after it change only documents and the layout configuration, which CI does not read.

| Figure | Target | Measured | Make target | Revision |
| --- | --- | --- | --- | --- |
| MAC utilization, two INT8 GEMMs M = N = 256, K = 1,024, DIM 32, stall-free | at least 90% | 99.70% | `make test` (`util`) | 976eb18 |
| The same with 20% random read stalls | at least 70% | 79.27% | `make test` (`util_stall`) | 976eb18 |
| Matrix engine, malformed descriptor, doorbell to status, empty ring and behind a running command | at most 16 cycles | 16 and at most 3 cycles | `make test` (`desc_budget`, `err_precedence`) | 976eb18 |
| Matrix engine, abort to `ABORT_DONE` under traffic | at most 300 cycles | at most 14 cycles | `make test` (`abort_sweep`) | 976eb18 |
| Vector SOFTMAX BF16, R = 64, L = 4,096, stall-free / 20% read stalls | at least 90% / 70% | 97.77% / 77.96% | `make test` (`vec_rate_long`, `vec_rate_long_stall`) | 976eb18 |
| Vector SOFTMAX BF16, R = 1,024, L = 256, stall-free / 20% read stalls | at least 90% / 70% | 99.19% / 78.99% | `make test` (`vec_rate_mid`, `vec_rate_mid_stall`) | 976eb18 |
| Vector LAYERNORM BF16, R = 256 (four commands of 64 rows), L = 4,096, stall-free / 20% read stalls | at least 90% / 70% | 96.61% / 77.09% | `make test` (`vec_rate_norm`, `vec_rate_norm_stall`) | 976eb18 |
| Vector SOFTMAX BF16, R = 4,096, L = 16, stall-free / 20% read stalls | reported only | 87.99% / 76.69% | `make test` (`vec_rate_short`, `vec_rate_short_stall`) | 976eb18 |
| Vector malformed descriptor, doorbell to status, empty ring and behind a running command with 20% stalls | at most 16 cycles | 16 and at most 3 cycles | `make test` (`vec_desc_budget`) | 976eb18 |
| Vector abort to `ABORT_DONE` under traffic, no write after it | at most 300 cycles | at most 37 cycles | `make test` (`vec_abort_traffic`, `vec_abort_points`) | 976eb18 |
| Top-level, unit and model tests of both blocks | all pass | 208 passed, 0 failed | `make test` | 976eb18 |
| Line and branch coverage, matrix engine | at least 90% each | 453 of 455 lines, 482 of 483 branches | `make coverage` | 976eb18 |
| Line and branch coverage, vector unit | at least 90% each | 517 of 517 lines, 332 of 332 branches | `make coverage` | 976eb18 |
| Functional cover points | every bin | 168 of 168 (matrix engine), 126 of 126 (vector unit) | `make coverage` | 976eb18 |
| Formal proofs | all pass | 20 passed (8 of the matrix engine, 12 of the vector unit), 0 failed | `make formal` | 976eb18 |
| Deliberate test bugs (mutants), 30 per block | every one caught, proved equivalent or waived | 24 caught, 4 proved equivalent and 2 waived in the matrix engine, and 22 caught, 6 proved equivalent and 2 waived in the vector unit | `make mutants` | 976eb18 |
| DIM 8 flat synthesis, slow corner, 400 MHz | no negative slack | 330,052 cells, worst slack +183.1 ps | `make synth` | b43ee31 |
| DIM 32 hierarchical synthesis, slow corner, 400 MHz | no negative slack | 3,074,505 cells, worst slack +556.6 ps | `make synth` | b43ee31 |
| `cmx_vec_top` hierarchical synthesis, slow corner, 400 MHz | no negative slack | 1,248,942 cells, worst slack +756.4 ps | `make synth` | b43ee31 |
| DIM 8 netlist in `gls_gemm` / vector netlists in `gls_vec` | pass | pass, 3 commands in 409 cycles / 5 commands in 680 cycles, as in the RTL | `make gls` | b43ee31 |
| DIM 8 and vector netlists from X, control outputs after reset | all known | all known for 64 cycles | `make xcheck` | b43ee31 |
| Matrix engine unit layouts at DIM 8 under the composing port budgets, WC and BC | routed, no DRC violation, no negative setup or hold slack, and the other layout checks of `syn/README.rst` section 4.1 | 15 of 16 units and blocks pass. `cmx_post` meets setup and hold with no DRC violation but misses the maximum slew check at WC (Known issues). | `make pnr` | per unit, 342fb9e to 96ec8eb, `syn/README.rst` section 6.2 |
| Vector unit layouts, WC and BC | routed, no DRC violation, no negative setup or hold slack, and the other layout checks of `syn/README.rst` section 4.1 | `cmx_vec_seq`, `cmx_vec_desc_check`, `cmx_vec_agen`, `cmx_vec_unpack` and the two lane blocks pass. `cmx_vec_out`, `cmx_vec_params` and `cmx_vec_rsp_fifo` failed hold in a first attempt, and three units have no completed layout (Known issues). | `make pnr` | per unit, 815af28 and 976eb18 (failures b43ee31 and 6cccddb), `syn/README.rst` section 6.6 |

## Known issues

| Item | Reason |
| --- | --- |
| Layout of DIM 32 and of `cmx_top` | Not laid out: `cmx_top` is about 330,000 cells at DIM 8, so layout runs unit by unit, and the reset synchronizer and top-level glue of both blocks are in no unit run. |
| Vector unit layouts | First attempts: `cmx_vec_out` stopped in hold repair after CTS at -475.6 ps (parent flops against the lane block insertion delay), `cmx_vec_params` at -69.6 ps (RAM macro pins fed straight from the unit inputs), and `cmx_vec_rsp_fifo` was routed with 0 DRC but -0.8 ps of hold at BC, so release 1.1 is not yet made (`syn/README.rst` section 6.6). |
| Vector unit layouts not finished | `cmx_vec_stats` (16 lane blocks placed), `cmx_vec_writer` and `cmx_vec_rowmath` have no completed layout. |
| Router memory | The detailed routers of `cmx_post` (17.0 GB), `cmx_stage_a` (12.2 GB) and `cmx_pe_array` (10.6 GB) cannot run side by side on a 24 GB host (`syn/README.rst` section 6.5). |
| `cmx_post` maximum slew | A buffer on the `out_fmt` field copy drives four lane blocks with a slew of 340.8 ps at WC, past the 320 ps limit, and the lane block pins see up to 522 ps, which no check flags. A slew repair margin of 20% did not remove it, and a layout with one field copy per pair of lanes stopped in hold repair at the buffer limit (`syn/README.rst` sections 6.2 and 6.5). |
| Slew at hardened block pins | The block abstracts set no slew limit, so `make pnr` does not check the slew at a block pin. In `cmx_pe_array` 18 PE block inputs see more than 320 ps at WC (worst 380.5 ps, at a `rst_n`), and in `cmx_post` the lane inputs up to 522 ps, so the block timing there is extrapolated (`syn/README.rst` section 6.2). |
| Paths in no layout run | The wires between units, the read credit gates of `cmx_vec_top` and the tag FIFOs are in no unit run, because neither block top is laid out. `make synth` times the gates and FIFOs without wires (`syn/README.rst` section 3.1). |
| Gate-level flip-flop models | `make gls` runs behavioural ASAP7 flip-flop models (`dv/gls/asap7_seq.v`), because Verilator 5.052 can pass a value through two vendor UDP flops on one clock edge. `make xcheck` runs the vendor models. |
| Netlist revision not checked | `make gls` and `make xcheck` take whatever netlist the synthesis folder holds, with no check that it was built from the current RTL. |
| Vector X check memory | The Icarus compile of the whole vector netlist peaks at 11.2 GiB, close to the 12 GiB limit of the target, so `XCHECK_VEC_LANES=unknown` is the setting for a busy host. |
| Flush gap in simulation | No test offers a wavefront within three cycles of a flush, so the launch hold of `cmx_feed` is checked by the bounded drain proof only. |
| Register-file write mask | `wmask_in` of the macros is tied high as if active high, because no platform view states its polarity. |
| Controls left to synthesis buffering | The row load of `cmx_writer`, the parameter set select of `cmx_post`, the format copies of `cmx_vec_writer` (merged by synthesis into one net of 121 pins) and the broadcast registers of `cmx_vec_out` (up to 144 pins) reach their loads through buffering, and time with margin. |
| Bounded proofs and argued assumptions | The matrix writer (12 cycles), drain credit (30 cycles) and vector completion bound (80 cycles) proofs are bounded, and both abort bound proofs assume a port drain time of 90 cycles that is argued, not proved. |
| Proof sizes and contracts | Port A read credits are proved at 4, not 32. The vector control proofs assume that the datapath keeps row order. The RTL's own assertions join no proof, so each harness restates what it needs. |
| Response FIFO depth | Nothing checks at elaboration that `rsp_depth` is at least `rd_outstanding`, and a smaller response FIFO overflows. |
| Vector writer region assertion | The RTL assertion of `cmx_vec_writer` checks the whole Y span, not each row. The per-row check is in the bind checker and the proof. |
| Unhit coverage points | A per-command count of 2^32 in `cmx_post`, one `default` arm of `cmx_cmd_ring` and the same-cycle read and write arm of the register-file model are not reached in simulation. |
| Coverage from the initial state | Two `default` arms of the state cases of `cmx_cmd_ring` count as hit from the random state before reset in some seeds, not in operation. |
| Returning arms excluded | Verilator 5.052 counts zero for a case item or `if` arm that returns, so those arms (the lane combine selection among them) are excluded and checked by the bit-exact results only. |
| Coverage sampling | Matrix read-error positions are classified for GEMM tiles only, and a vector abort between a descriptor read and the first data transfer falls in no phase bin. |
| Review finding 11 | Counter saturation is covered by the counter proof and assertions, because no simulation reaches 2^32 events. |
| Random ranges | The matrix random tests draw sizes up to 3 x DIM and K up to 200, with the wider shapes from the `sweep_*` and directed tests. The vector random tests run on three seeds each in `make test` (`doc/verification.rst` section 6 gives the wider sweeps). |
| Checker declarations | Tests that abort or reset declare only the commands that must complete, so their checker counts are lower bounds. |
| Mutant waivers | Rows 8, 24, 59 and 60 are waived without a proof, and rows 31, 45, 47, 56, 58, 63 and 64 are proved equivalent under stated input assumptions (`dv/mutants_eqy/README.rst`). |
| Abort checks that restate | The halt assertions of `cmx_agen_a`, `cmx_agen_b` and `cmx_cmd_ring` restate their assignments, and the quiet check of `vec_abort_last_write` starts at the register read of `ABORT_DONE`, not in cycle A. |
| CI time | `.ci/run` took 31 minutes (121 CPU minutes) with `CI_JOBS=4` on an eight-core host that routed layouts beside it, against an aim of half an hour. It was not timed on an idle or a two-core host. |
| Vector unit area | Each of the 32 statistics and output lanes has its own exp2 unit, about 530,000 cells in all, because each lane takes one element a cycle. |
| Vector numerics near the FP32 top | Rounding t = c x to 24 bits can move a SOFTMAX weight by a large factor there, so the error bound of `doc/vec_interface.rst` section 7.13 holds but says little. |
