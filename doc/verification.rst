==========================================
Coot-MXE Verification
==========================================

1 Testbench
===========

Both blocks are verified at their top level in Verilator 5.052 with
assertions on, from random initial state, against one transaction-level C
reference model per block over DPI-C. The models were written from
``doc/interface.rst`` and ``doc/vec_interface.rst`` without reading the
RTL. Every status entry and every written byte is compared with the model.

The matrix engine's testbench (``dv/tb/tb_top.sv``) drives the ring and the
registers, serves both read ports from a scratchpad model with random
stalls and injected read errors, and applies random write backpressure.
The PE array (with its drain under backpressure and flush), the
post-processing lane, the RAM-backed row FIFO and the status table have
unit testbenches of their own (``dv/unit``).

Every outcome that ``doc/interface.rst`` gives where requests meet on one
register, port or region has a directed test (``tests_spec_ctl.svh``,
``tests_spec_data.svh``), among them stray read responses, register reads in
the retire cycle, ``ENABLE`` writes around ``ABORT_DONE``, slot rewrites,
write order and overlapping inputs. The ``sweep_*`` tests widen the random
draws to long K, large M and N, wide convolution kernels, random read
faults, aborts in the drain, random resets, ``ENABLE`` pauses and AXI4-Lite
response backpressure.

The vector unit's testbench (``dv/tb/tb_vec_top.sv``) shares the scratchpad
port models, the register and ring driver (``dv/tb/tb_ring_env.svh``) and
the scratchpad images of the C side (``dv/model/cmx_spad.c``) with the
matrix engine. Its tests (``dv/tests/tests_vec_*.svh``) run every operation
in every format pairing, both NaN policies, masks, in-place commands, the
corners of its design review, read errors on either port, write
backpressure, aborts, resets in mid-traffic with an access in the first
cycle after, and the rate targets. The arithmetic units, the statistics
path, the output path and the writer have unit testbenches of their own,
each against its own reference.

2 Independent checkers
======================

Two checkers of the matrix engine read the trace of each run. NumPy
(``dv/py/check_int.py``) recomputes the commands with integer inputs and an
INT8 output. Exact rationals rounded once (``dv/py/check_fp8.py``, with
ml-dtypes decoding E4M3) recompute the commands with E4M3 inputs or a float
output. ``dv/py/check_vec.py`` recomputes every result of the vector unit
in float64, with ml-dtypes for BF16 and E4M3, against the error bounds of
section 7.13 of ``doc/vec_interface.rst``.

The checkers take only the commands retired as ``OK``, so the results of
``READ_ERROR`` commands are compared with the model alone. Every test
declares how many commands each checker must find, which appends one line
to the trace when the test finishes. A run fails when a checker finds fewer
commands than declared, or when the trace holds no declaration or more than
one. Random tests count the commands they stage, and tests that abort or
reset declare only the commands that must complete, so their counts are
lower bounds.

3 Coverage
==========

Every ``make test`` run writes its own Verilator coverage file, and
``make coverage`` merges them (``scripts/coverage_report.py``). Line and
branch figures count Verilator's line and branch points in ``rtl/``, with
the exclusions and their reasons in ``dv/coverage_waivers.txt``. The files
are grouped by block: the vector unit holds every ``cmx_vec_*`` and
``cmx_fp_*`` file, and the matrix engine every other file, the shared
modules included, with the hits of both blocks. Section 6.2 of
``doc/vec_microarchitecture.rst`` lists the runs that feed each group. The
functional cover points of the two test plans sit in
``dv/tb/tb_coverage.sv`` and ``dv/tb/tb_vec_coverage.sv`` (section 6.1 of
that document). The report names every unhit point and fails on an unhit
bin, on a plan without bins, or on lines or branches of either block below
90%.

4 Formal proofs
===============

``make formal`` runs the SymbiYosys proofs at small sizes and fails on any
result other than a pass, a time-out included. The matrix engine's proofs
show that ``cmx_fifo`` and ``cmx_rd_mux`` lose, duplicate and reorder
nothing, and that the sequencer retires every accepted command once with
one status entry, presents no request after ``ABORT_DONE`` and reaches
``ABORT_DONE`` within a bound after an abort. Each saturating counter stops
at its maximum. The writer writes only the valid rows and bytes of clean
tiles at their own addresses, the drain credit never lets a capture
overwrite a shadow being drained, and no wavefront reaches the array before
the PEs have taken a flush. They are listed in section 11 of
``doc/microarchitecture.rst``. Each property is also a concurrent
assertion, in ``dv/bind`` or, for the flush gap, at the end of
``cmx_feed``, which every simulation build compiles.

The vector unit's proofs show that the row loop takes every row of a
command once and in order and retires the command once, that a statistics
slot and a statistics FIFO entry are taken and freed once per row, that
``ABORT_DONE`` follows an abort within 110 cycles, that a row and a command
complete within a bound when the ports do not stall (bounded at 80 cycles),
that every write lies in a row of the command's Y region with strobes on
exactly that row's bytes, and that the read credits and the output buffer
credits never overrun or leak. Section 7 of ``doc/vec_microarchitecture.rst``
lists them with their sizes and assumptions, and their concurrent twins
(``dv/bind/cmx_vec_*_sva.sv``) are bound into every vector simulation
build.

5 Mutants
=========

The mutant table ``dv/mutants.tsv`` holds 30 deliberate test bugs for each
block, one line each, drawn across the units of the block by
``scripts/mutants_draw.sh``. ``make mutants`` applies each to a copy and
runs its test, and the equivalence proof of a surviving row marked
equivalent (``dv/mutants_eqy``) runs in the same slot. Rows 3, 7, 10 and 11
left the table when the ring logic moved into ``cmx_cmd_ring``, because
their lines were gone, and four matrix rows were drawn in their place. The
table gives the test that catches each row, the proof, or the reason for a
waiver.

6 Random ranges and seed sweeps
===============================

The random generators of the matrix engine draw GEMM sizes up to 3 x DIM
and K up to 200, and CONV dilation up to 2. Long K, large M and N, wide
kernels with dilation, random read faults, aborts in the drain and random
resets are reached by the ``sweep_*`` tests, and in-place GEMM and regions
at the scratchpad end by directed tests only. A sweep of 1,744 further
seeds of the random tests ran at DIM 8 only, on the revision that added the
``sweep_*`` tests, and found no failure.

Through the seeded result targets of ``dv/tests.mk``
(``results/<test>.<seed>.res``), 2,940 further runs of the abort, reset,
random and backpressure tests of both blocks at DIM 8 (seeds from 1001,
read latencies of 1, 4 and 20 cycles) found no failure on revision c8e757c.
The random vector tests of ``make test`` run on three seeds each
(``vec_rand``, ``vec_rand_stall``). A sweep of 1,493 further seeded runs of
eight vector tests (seeds from 2001, read latencies of 1, 4 and 20 cycles
where the test takes them) found no failure on revision b34e31a, whose RTL
is that of release 1.1 and whose testbench lacks only the concurrent twins
of the vector proofs and the test ``gls_vec``. It ran ``vec_rand`` and ``vec_rand_stall`` 281
times each, ``vec_abort_traffic``, ``vec_reset``, ``vec_backpressure``,
``vec_read_errors`` and ``vec_abort_points`` 180 times each, and
``vec_short_rows_stall`` 31 times. ``vec_rand_stall``,
``vec_short_rows_stall`` and ``vec_abort_traffic`` choose their own read
latency, and ``vec_reset`` uses the given one in its first two phases only.
The NumPy checker took 48,688 commands, with a largest error of 0.67 of its
margin, and the slowest ``ABORT_DONE`` came 41 cycles after its abort.
