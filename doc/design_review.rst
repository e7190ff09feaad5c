==================================
Coot-MXE Design Review Findings
==================================

1 Findings
==========

The architecture was worked through by reviewers who had no part in it,
with concrete cases for ordinary operation, for limits, errors and mode
changes, and for the budgets. Each finding below was shown with a failing
case. The table gives the case, its severity, the fix now in the design and
the test or run that covers it. Plain names are top-level tests of
``make test``, names that start with ``tb_`` are unit testbenches, and proofs
are run by ``make formal``.

.. list-table:: Findings of the first review
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - In-place results depended on read timing. With M = N = K = 64 and
       C = A at equal strides, tile (0, 0) overwrote rows of A that tile
       (0, 32) still had to read.
     - high
     - ``in_place`` permits only a GEMM with N at most DIM, equal bases and
       equal strides. Any other overlap is ``BAD_OVERLAP``.
     - ``inplace``
   * - 2
     - Two transpose slots left a read round trip idle at every chunk, so
       only 32 of every 37 cycles were MACs (86.5%) with a 4-cycle read.
     - high
     - Three flop slots, one refilled while two are consumed. B FIFO of 32
       rows.
     - ``util``, ``util_stall`` at DIM 32 with a read latency of 4
       (``make test-util``)
   * - 3
     - A parameter set was freed when the drain ended, while rows still in
       the post-processing pipeline read it (M = 8, K = 64, N = 1024, FP32
       output).
     - high
     - The set is freed when the last row of the last-of-column tile leaves
       the last stage that reads it.
     - ``fp32_wide``, ``param_wide``
   * - 4
     - At DIM 8 every n tile of a row wrote bytes 0 to 7 of beat 0.
     - medium
     - The writer places a short row at byte ``(n0 x out_bytes) mod 32``
       with shifted strobes.
     - At DIM 8, with several n tiles per command: ``gemm_multi`` (INT8),
       ``fp32_wide`` (FP32 and BF16) and ``gemm_k1_m33`` (E4M3)
   * - 5
     - The edge column fetched DIM/4 parameter beats and read past the
       table, wrapping at the scratchpad end. Padded rows were counted as
       saturations.
     - medium
     - Fetch ``ceil(valid_cols / 4)`` beats. Count saturations only for
       valid rows and columns.
     - ``param_edge``, ``err_read_faults``, ``gemm_k1_m33``
   * - 6
     - A malformed descriptor behind a running command, read with a 4-cycle
       stall, reported at 17 cycles.
     - medium
     - The next slot is prefetched and checked while a command runs. A cold
       descriptor is read in the cycle after the doorbell, and its bound is
       stated for an unstalled read.
     - ``desc_budget``, ``err_precedence``
   * - 7
     - Region ends taken as ``base + rows x stride`` undercounted: M = 1,
       K = 65,536, A = 65,280 passed and wrapped to beat 0. A CONV pixel
       stride below ``ceil(C/32)`` was not checked.
     - medium
     - ``end = base + (rows - 1) x stride + row_beats`` in at least 40
       bits, and the pixel stride is checked.
     - ``region_edges``, ``region_long_k``, ``conv_region_end``, and
       ``conv_validation`` for the pixel stride
   * - 8
     - Abort left the drain credit, token FIFOs, transpose slots, B FIFO and
       parameter sets with stale contents, so the next command hung or used
       them.
     - high
     - One flush pulse after the last response returns all per-command
       state to reset. Acceptance asserts empty FIFOs and full credits.
     - ``err_abort_points``, ``abort_sweep``
   * - 9
     - Around acceptance, a late validation verdict retired a second status,
       ENABLE stayed set after an abort with no command, and a request
       presented but not accepted was answered after ``ABORT_DONE``.
     - high
     - Abort is a sequencer state with one retire path. Verdicts during the
       abort are dropped, and ``ABORT_DONE`` waits for presented requests,
       open reads and validation.
     - ``abort_sweep``, ``err_abort_points``, ``err_abort_retire``,
       ``abort_stalled`` and the sequencer retire proof (``seq_retire``)
   * - 10
     - ``RING_HEAD`` writes were not checked, so head = 0x40 on an empty
       ring ran 64 stale descriptors.
     - medium
     - A head write is taken only while disabled and idle and only if it
       moves forward and not past the tail.
     - ``doorbell``, ``err_doorbells``, and ``spec_head_wrap``, which
       runs the failing case with a valid descriptor in every slot
   * - 11
     - A 32-bit per-command NaN count wrapped to zero with stride-0 all-NaN
       operands.
     - low
     - Every counter saturates.
     - The counter proof (``counters``) and the saturation assertions in
       simulation. ``cover_counters`` saturates the register counters from
       deposited values. Partly: no simulation reaches 2^32 events, so the
       per-command counts of the failing case are covered by the proof
       alone.

The reviewers also recomputed budgets that hold: the 54-bit accumulator,
the descriptor size (188 bits for GEMM and 241 for CONV), the abort time,
the PE stages at 2.5 ns, the 32-bit counters and the B FIFO round trip.

2 Findings of the second review
===============================

A second reading of the plan found the cases below. Each held for the plan
and is settled in the specification.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - A descriptor prefetched before a pause survived it. After the running
       command retired with ENABLE clear, software rewrote the slot and set
       ENABLE, and the stale copy could run.
     - high
     - The prefetched descriptor, including a read or a validation in
       flight, is discarded when a command retires with ENABLE clear, and
       the head is read again after ENABLE is set.
     - ``prefetch_pause``, ``err_enable_retire``
   * - 13
     - The abort flush could fire while a stalled request was still
       presented, so its late response met an empty tracker and a full
       credit.
     - high
     - No new request is started on any port from the abort. Reads already
       queued in the port mux (at most two per port) are still presented,
       and the flush waits until every presented request has been accepted
       and every read has returned. A read not yet accepted by the mux is
       withdrawn at the abort.
     - ``abort_stalled``, ``abort_queued_reads``, ``abort_window``, and
       the read count checker bound to both tops
   * - 14
     - Setting ENABLE during an abort had no defined effect.
     - medium
     - ENABLE stays clear and writes of 1 are ignored until ``ABORT_DONE``,
       including in the write that sets ``ABORT``.
     - ``abort_enable``

3 Findings of the control distribution and memory review
=========================================================

The bounded-fanout control of the PE array, post-processing and writer, and
the register-file macros behind ``cmx_ram_1r1w`` changed the architecture
and were reviewed in the same way. The review worked flush in the drain
lookahead and with the drain FIFO full, drain stalls of 0 to 40 cycles, a
format change between commands, back-to-back tiles with K = 1, an output
ready that toggles every cycle, parameter set release, the writer copies at
tile and command boundaries, the RAM FIFO at every fill level with push, pop
and flush in one cycle, and a status write held against a table read. It
found one fault, listed below. The drain throughput, the abort bound, the
utilization budget and the 16-cycle descriptor budget were recomputed and
hold.

.. list-table:: Findings of the control distribution and memory review
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - The memory section promised that a register-file read holds its word
       while ``rd_en`` is low, and the macro model did so, but the macro
       liberty view gives the output only in the cycle after a read. A user
       that relied on the hold would pass in simulation and fail on the
       macro.
     - low
     - The model returns X in every cycle but the one after a read, and
       the section states it.
     - ``tb_cmx_ram_fifo``, ``tb_cmx_csr_table``, the top-level suite


4 Findings of the late change review
====================================

Four changes made after the third review were reviewed in the same way. They
are the read mux dropping a response with no read open, the launch hold of
``cmx_feed`` after a flush, port delays taken from a register of the unit,
and the behavioural flip-flop models of the netlist build.

For the read mux the review worked a response in the cycle of a port
handshake, also with a requester accepted in that cycle, a stray response
(one with no read open) while requests are held in the output register and
the skid, a stray in the first cycle after reset, strays on both ports at
once, and strays in every cycle without an open read through six aborts, the
flush cycles included. With the open count at its limit, at least
``MaxOutstanding - 2`` reads are open on the port, so a response then always
answers a read. The mux proof (``rd_mux_order``) leaves the port response
free, and a cover run of its harness reaches each of the cases on one port.
``spec_stray_response`` and ``rd_extra_rsp`` run the reset, held-request and
two-port cases at the top level, and ``spec_stray_abort`` raises strays on
both ports through six aborts, added after this review. No fault was found.

For the feed the review worked a flush followed at once by a tile, tiles
with K = 1 offered from the flush cycle on, and a flush while the feed
waits for a B row or for the drain credit. A flush comes only at the end of
an abort, so the hold never applies in the utilization runs, and the
utilization figure was measured with the hold in place. The assertion at the
end of ``cmx_feed`` and the drain proof both require empty flags on every
row in exactly the three cycles after a flush, and a hold one cycle short
fails the drain proof at its fifth step. No test can offer a column within
three cycles of a flush, so in simulation the concurrent form never meets
the case that it guards, and the gap rests on the bounded drain proof. No
fault was found.

For the constraints the review checked that every input except ``clk`` and
every output has a minimum and a maximum delay, and that every unit laid out
has a register. A design without one stops ``read_sdc`` with an error,
because the reference pin is then empty. Neither the hold budgets (finding
16) nor the setup budgets (finding 18) composed.

For the netlist models each of the five modules was compared with its
vendor cell in Icarus over 200,000 random steps of clock, data, set and
reset. The polarity of QN and the priority of set over reset match the
vendor tables, and with one asynchronous input tied the models match in
every step. With both inputs driven they differ only when SETN rises while
RESETN is still low, where the vendor cell goes to QN = 1 at once and the
model waits for the next event. Every asynchronous reset in the RTL loads a
constant, so synthesis ties the other input high (``cmx_feed`` mapped with
``dfflibmap`` has 43 such flops with SETN tied and one with RESETN tied).
X values and timing checks are not modelled. A netlist that uses
``DFFLQNx1``, ``ICGx1``, ``DHLx1`` or ``SDFHx1`` stops the cell library rule
of ``make gls``, and one that uses ``DFFHQNx2`` gets the behavioural model.
The faults found are listed in the following table.

.. list-table:: Findings of the late change review
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - A path that runs from a flop of one unit to a flop of another is
       timed by neither unit run. Each run credits the other side with the
       125 ps minimum delay, and the reference pin assumes that both clocks
       arrive together. Timed in OpenSTA at the fast corner with the
       constraint file, a driving unit of one ``DFFHQNx1`` had an output
       hold slack of +153.6 ps and a receiving unit of one ``DFFHQNx1`` an
       input hold slack of +114.1 ps. Joined, the path had +21.4 ps with
       equal clocks and -1.6 ps with the receiving clock about 23 ps
       later. ``cmx_feed`` drives the flag registers of PE(0, 0) in this
       way, through one gate.
     - medium
     - Fixed. Every output holds its value for a fixed time after the
       clock at its reference register, every input assumes that time as
       its minimum delay, and a hold uncertainty covers the skew between
       units (Coot-MXE Synthesis and Layout, section 3.2).
     - The two-unit check of Coot-MXE Synthesis and Layout, section 3.2,
       on revision 9ba6861. The unit layouts of section 6.2 of that
       document meet the budget at every port.
   * - 17
     - The ``make gls`` result in the README and in section 6.4 of the
       synthesis document comes from the build with the vendor flip-flops,
       and the README still says that the cause of the failure was not
       found. The target now builds the behavioural models and no run of it
       is recorded, so the release table gives a result for a model that
       the Makefile no longer builds.
     - low
     - Fixed. ``make gls`` ran with the models on the netlist of revision
       ebf46d9 and passed, and both documents give that run.
     - ``make gls``
   * - 18
     - Every unit port had a maximum input and output delay of 500 ps, so
       a driving unit proved its output by 2,000 ps and a receiving unit
       assumed its input at 500 ps. A flop-to-flop path between two units
       could take 4,000 ps against the 2,500 ps period, and 1,500 ps more
       through a third unit, while every unit run passed. ``col_valid`` of
       ``cmx_stage_a`` passes ``cmx_feed`` as ``b_row_ready`` into the row
       FIFO of ``cmx_stage_b`` in this way.
     - medium
     - Fixed. Each net between units has one boundary time, which is the
       output limit of its driver and the input delay of its receivers, and
       a handshake chain through units has a share of the period for each
       unit it passes (Coot-MXE Synthesis and Layout, section 3.1).
     - The unit layouts of ``make pnr`` under these budgets (Coot-MXE
       Synthesis and Layout, sections 6.2 and 6.6, with the failed layouts
       and the miss of ``cmx_post`` in section 6.5). A trace of the
       combinational port paths of every unit with Yosys matches the
       table, and a check of the port connections of both tops finds no
       net whose receivers assume an earlier time than its driver meets.


5 Findings of the vector unit plan review
=========================================

The vector unit plan was worked through by a reviewer who had no part in
it, with the requirements and the plan only. Four faults were shown with a
failing case, and the plan was fixed before the specification and the RTL
were written. The faults are listed in the following table, with the tests
of ``make test`` that cover them.

.. list-table:: Findings of the vector unit plan review
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - E4M3 input overran read port A. SOFTMAX with E4M3 input on a
       stall-free port with a 4-cycle read: 32 reads issued in 32 cycles
       and their responses arrived one per cycle, but the unpack takes an
       E4M3 beat over two cycles and responses have no ready, so half the
       beats were lost and K and S were wrong with no error.
     - high
     - Both read ports have a 32-beat response FIFO, and a read credit
       returns when its response leaves the FIFO.
     - ``vec_e4m3_fast`` (bit-exact with the model at a read latency of 1)
   * - V2
     - A 16-row statistics FIFO could not keep short rows streaming. With
       4,096 rows of L = 16 a slot is held for two read round trips and the
       row-end latency (about 45 cycles), so 16 slots gave at most 16 rows
       per 45 cycles.
     - medium
     - The FIFO holds 64 rows, a slot is taken when the row's port A job is
       formed, just before its first statistics read, and freed when the
       output pass takes the statistics, and row math
       accepts one row per cycle.
     - ``vec_rate_short``, ``vec_rate_short_stall`` (rate reported), and
       ``vec_rate_mid`` for the L = 256 target. The proofs
       ``vec_stats_slots`` and ``vec_stats_fifo`` for the slot count and
       the FIFO
   * - V3
     - FP32 intermediates overflowed or flushed for legal finite inputs.
       x = -1.5 x 2^127 with c = log2 e rounded t to -inf and wrote zeros
       instead of 1/L, RMSNORM of 2^70 overflowed the sum of squares, and
       RMSNORM of 2^-70 with eps = 0 flushed to r = infinity. A negative c
       swapped which infinity has weight zero.
     - medium
     - Everything after the decode is carried in an internal float with the
       FP32 significand and a 10-bit exponent, with no flush to zero, and
       infinities are classified by the sign of t.
     - ``vec_specials``, ``vec_nan_edges``, with every result also checked
       in float64 by ``dv/py/check_vec.py``
   * - V4
     - A partly written last row let the command retire before its writes
       landed. R = 1, L = 4,096, a read error on input beat 255 in the
       output pass: beat 255 was dropped and the row counted as suppressed
       while earlier beats were still in the lanes, so the status, the head
       and ``CMD_DONE`` came first, the next command could read a stale Y,
       and an abort could reach ``ABORT_DONE`` before the last write.
     - medium
     - A row is done only when every output beat of it has been accepted or
       dropped, the command retires on its last row done, and an assertion
       checks that no write follows retirement.
     - ``vec_error_then_read``, ``vec_error_then_abort``
