==============================================
Coot-MXE Vector Unit Microarchitecture
==============================================

1 Design
========

The vector unit is built from the matrix engine's common modules (register
slave, command ring and status table, read request multiplexer, FIFOs and
RAM wrappers) and its own units. This document gives the unit contracts,
pipelines, credits and RAMs. The behaviour at the ports is specified in
``doc/vec_interface.rst``.

2 Control and integration
=========================

2.1 Common modules
------------------

The register slave, the command ring and the abort sequence are the matrix
engine's own modules, shared through parameters. The vector unit adds only
its row loop, its validation and its address generators. The common modules
and what each block sets are listed in the following table.

.. list-table:: Common control modules
   :header-rows: 1
   :widths: 20 40 40

   * - Module
     - Contents
     - Parameters and inputs set per block
   * - ``cmx_csr``
     - AXI4-Lite slave, doorbells and their checks, ``CTRL``, interrupt
       causes, counters, status table
     - ``IdValue``, ``ConfigValue``, and the event that the counter at
       0x05C adds (``count_event``): wavefront launches in the matrix
       engine, empty rows in the vector unit
   * - ``cmx_cmd_ring``
     - Ring fetch, descriptor prefetch, validation handshake, acceptance,
       status entry and retirement, abort sequence, ``cmd``,
       ``cmd_start``, ``flush`` and ``halt``
     - The descriptor type ``desc_t``, the loop's end (``loop_done``), its
       status counts (``run_entry``) and its idle report (``loop_idle``)
   * - ``cmx_rd_mux``
     - Port sharing, open-read limit, response routing
     - Number of requesters
   * - ``cmx_fifo``, ``cmx_ram_fifo``, ``cmx_ram_1r1w``
     - Flop FIFO, FIFO on register-file macros, RAM wrapper
     - Data type and depth

``cmx_seq`` of the matrix engine keeps its tile loop and token FIFOs and
instantiates ``cmx_cmd_ring`` with ``cmx_desc_t``. ``cmx_vec_seq`` does
the same with ``cmx_vec_desc_t``. ``cmx_cmd_ring`` reads only the
``irq_en`` field of the descriptor, which both layouts place at word 0 bit
10. The status entry code of a completed command is ``READ_ERROR`` when
the suppressed count of ``run_entry`` is not zero and ``OK`` otherwise.

``cmx_vec_desc_check`` is a five-stage pipeline like ``cmx_desc_check``.
Stage 1 checks the opcode, formats, reserved bits, dimensions and value
fields and forms the row lengths in beats, stage 2 the stride products
``(R - 1) x stride`` and the P end, stage 3 the X and Y ends in 40 bits and
stage 4 the region and overlap flags. Stage 5 registers the first failing
code. The verdict takes as many cycles as the matrix engine's, so the
16-cycle retirement bound holds in the same way.

2.2 Row loop
------------

``cmx_vec_seq`` walks the rows of a command twice, once for each pass, on
two copies of the same counters: row index, row address (``x_base`` plus
the stride per row), rows left and the causal limit ``r + m + 1`` as a
19-bit signed count. The kept length ``n_r`` is the limit clamped to
``[0, L]``, and the beats to read are ``ceil(n_r in_bytes / 32)``. A row
job is formed in a register in front of each address generator and
refilled in the cycle the generator takes it, so one row can be issued per
cycle on each port.

A port A job is formed only while a statistics slot is free. The slot
count rises when the job is formed and falls when ``cmx_vec_out`` pops the
row's statistics, at the last slice of the row's output pass, so at most
``stats_slots`` (64) rows sit between the statistics pass and the output
pass and the statistics FIFO of ``cmx_vec_rowmath`` cannot overflow. A
port B job is formed only for a row whose statistics are ready
(``ready_valid`` of ``cmx_vec_rowmath``, one pulse per row in row order)
and, for the norms, after ``load_done`` of the parameter load. The
``ready_err`` bits wait in a 64-entry FIFO until their row is formed. A
row whose statistics pass saw a read error, and every row of a command
whose parameter load saw one, goes to port B with ``skip`` set, so it
reads nothing and its marker passes through the output path to the
writer.

The parameter load job is presented at ``cmd_start`` of a LAYERNORM or
RMSNORM command: ``ceil(L / 16)`` gamma beats from ``p_base``, followed by
as many beta beats for LAYERNORM. Port B takes it before any row.

The writer's row done of the last row (``cmd_last``) is registered, and
the registered pulse is the loop end (``loop_done``) that the ring sees.
The loop thus ends in the cycle after the acceptance of the command's last
write, as in the matrix engine, and an abort taken in the acceptance cycle
finds the command still running, so it retires as ``ABORTED``. Suppressed
rows are counted in 16 bits, saturating, and a row reported empty and not
suppressed sets ``EMPTY_ROW`` and pulses the event of ``CNT_EMPTY_ROWS``
one cycle later. The counter takes the event at the next edge, so it shows
the row from the second cycle after the row's last write is accepted. The
NaN and subnormal counts come from the port A unpack and the saturation
count from the writer.

2.3 Address generators and credits
----------------------------------

``cmx_vec_agen`` holds one job at a time and presents one read per cycle at
``addr + b`` with a tag, which enters the port's tag FIFO (32 entries) in
the cycle the read is taken. A job with no beats, or a skip row, sends one
marker tag without a read. The next job is loaded in the cycle the last
read of the current one is taken. The port B instance takes the parameter
load job ahead of a row job and tags its reads as parameter words.

Each generator holds a read credit from the cycle ``cmx_rd_mux`` takes a
read until its response leaves the response FIFO, and presents a read only
with a credit left and room in the tag FIFO. With ``rd_outstanding`` (32)
credits and a response FIFO of ``rsp_depth`` (32) beats, a response always
finds room, although responses have no ready and the port A unpack takes
an E4M3 beat over two cycles. Port B responses leave their FIFO only when
the output buffer has room for the slice (``emit_allow``), so write
backpressure holds back port B reads and nothing else.

2.4 FIFOs and RAMs
------------------

The control FIFOs and their storage are listed in the following table.

.. list-table:: Control FIFOs
   :header-rows: 1
   :widths: 28 14 16 42

   * - FIFO
     - Entries
     - Storage
     - Contents
   * - Response FIFO A and B (``cmx_ram_fifo``)
     - 32
     - ``fakeregfile_32x46``, six columns each
     - Read response, 257 bits
   * - Tag FIFO A and B (``cmx_fifo``)
     - 32
     - Flops
     - ``cmx_vec_tag_t``, one per read or marker
   * - Statistics error FIFO (``cmx_fifo``)
     - 64
     - Flops
     - ``ready_err`` of rows not yet formed for port B

2.5 Abort and flush
-------------------

An abort is handled by ``cmx_cmd_ring`` as in the matrix engine. ``halt``
rises in the cycle the abort is taken. The row walkers form no new job,
the address generators present no new read or marker tag, and the writer
presents no new write. Reads already taken by ``cmx_rd_mux`` are still
presented, and their responses enter the response FIFOs. The ring waits
until both read ports and the writer report idle, which needs no response
FIFO to drain, and then pulses ``flush``. The flush returns the row
walkers, slot and ready counts, the parameter load request, the credits,
the tag and response FIFOs and every datapath unit to their reset state,
so a response FIFO that held beats back for lack of output credit is
emptied rather than drained.

3 Statistics path
=================

The statistics path reduces the port A beats of each row to the row's
statistics. It contains unpack A (``cmx_vec_unpack`` with ``Count`` set),
``cmx_vec_stats`` with sixteen ``cmx_vec_stats_lane`` instances and the
lane combine, and ``cmx_vec_rowmath`` with the statistics FIFO. Nothing in
it stalls. Every unit takes one slice or one row per cycle, so rows of a
single slice stream at the slice rate.

3.1 Unpack
----------

Both unpack instances take a tag and, for a tag with a read, the head of
the response FIFO. A beat leaves as one slice, or as two slices on
consecutive cycles for E4M3 input, lower half first. A tag without a read
gives one marker slice with ``first`` and ``last`` set. A parameter tag on
port B passes its raw beat to ``cmx_vec_params`` one cycle later and gives
no slice.

A slice enters the sixteen ``cmx_fp_decode`` instances only when the
two-slice output queue is sure to have room for it, counting the slice in
the decoders and the slice leaving the queue in the same cycle. The queue
presents a slice only while ``emit_allow`` is high. The decoders therefore
never hold a slice, and unpack B never releases a slice without an
output-buffer credit. Unpack A has ``emit_allow`` tied high and issues one
slice per cycle, two cycles after the beat leaves its response FIFO.

The screen stage after the decoders applies masks and classes in one
cycle. A lane is kept when its element lies below the tag's kept length,
the lane is below 8 for FP32 input and the beat was read without error.
The zero policy is applied here: a NaN-class element becomes weight zero
in SOFTMAX and a finite +0 in the norms, so the later units see the NaN
class only under the propagate policy. ``x0`` is lane 0 of the row's first
slice after the policy, held for the rest of the row. Unpack A adds the
NaN-class and subnormal lanes of each slice to the shared
``cmx_screen_count`` counters.

3.2 Statistics lanes
--------------------

Each lane registers its element, class, ``x0`` and the slice flags, and
keeps its own copies of the opcode and the decoded scale. The two
operations share one multiplier, one adder and two ``cmx_fp_to_fixed``
converters, whose inputs are switched by the opcode, since a command
reaches the lanes only after the previous one has left them. The cycle at
which each unit's inputs are presented, counted from the lane input
register, is listed in the following table.

.. list-table:: Statistics lane stages
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - SOFTMAX
     - LAYERNORM, RMSNORM
   * - 0
     - ``t = x c`` (multiplier)
     - ``d = x - x0`` (adder), with ``x0 = +0`` for RMSNORM
   * - 3
     - ``ceil(t)``
     -
   * - 4
     - Integer of the ceiling (converter A at scale 40), ceiling key
     - ``d d`` (multiplier)
   * - 6
     - Running ceiling
     -
   * - 7
     - ``t - k'`` (adder), rise of ``k'``
     - Running scales of ``d`` and ``d d``
   * - 8
     -
     - Terms of ``d`` and ``d d`` (converters A and B), rises
   * - 10
     -
     - Accumulator input register
   * - 11
     - ``exp2(t - k')``
     - Accumulate loop
   * - 21
     - Term of the weight (converter B at scale 0)
     -
   * - 23
     - Accumulator input register
     -
   * - 24
     - Accumulate loop
     -

The cycles follow from the ``Fp*Latency`` constants of ``cmx_vec_pkg``.
The SOFTMAX ceiling is held as a 34-bit order key, the internal float
with its sign folded so that unsigned order is numeric order, and, when
its magnitude is below 2^30, also as an exact 32-bit integer taken from
the converter. The running ceiling is then one unsigned compare and
select per cycle. The rise ``min(k' - k, 63)`` is formed in the next cycle:
zero for equal keys, the integer difference when both ceilings are below
2^30, and 63 otherwise, because two distinct integer ceilings of which one
is at or above 2^30 differ by 64 or more. The norms take the scale
``kv = ev + 1`` from the exponent field as a 12-bit integer, and a zero
term leaves the scale and the row's empty state as they are.

The accumulate loop holds only the arithmetic shift of the 56-bit sum by
the registered rise and the add of the registered term. The first term of
a row in a lane replaces the sum. At the last slice of a row each lane
reports its final scale and whether it took a term, at cycle 8 for SOFTMAX
and 9 for the norms, and its final sums at cycle 25 and 12.

3.3 Lane combine
----------------

``cmx_vec_stats`` combines the lanes from the final scales first. Two
stages find the largest key of the lanes that took a term, sixteen to four
and four to one, and a third forms each lane's rise to the row scale K by
the rule of the lanes. The rise vector waits in a delay line until the
lane sums arrive, 14 cycles for SOFTMAX, whose scales are final before
exp2, and none for the norms. Each lane sum is then shifted by its rise,
lanes without a term give zero, and a 60-bit adder tree, one level per
cycle, forms the row sum of each accumulator. ``cmx_fp_from_fixed``
converts it at scale 0 for SOFTMAX and at K for the norms.

The error and NaN flags of a row are gathered as its slices enter the
lanes. With the row index, ``cmd_last`` and ``x0`` they wait in a flop
FIFO of 36 entries until the row's sums leave. The sums of a row leave 35
cycles after its last slice enters ``cmx_vec_stats`` for SOFTMAX and 22
cycles for the norms. ``empty`` is set for a SOFTMAX row without a term
that is neither a NaN row nor errored.

3.4 Row math
------------

``cmx_vec_rowmath`` takes one row per cycle through a fixed pipeline. The
cycle at which each unit's inputs are presented, counted from its input
register, is listed in the following table.

.. list-table:: Row math stages
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - SOFTMAX
     - LAYERNORM, RMSNORM
   * - 0
     - ``invS = recip(S)``
     - ``m1 = S1 invL``, ``m2 = S2 invL``
   * - 3
     -
     - ``mean = x0 + m1``, ``q = m1 m1``
   * - 6
     -
     - ``var = m2 - q``
   * - 10
     -
     - Clamp of ``var`` to +0, ``var + eps``
   * - 14
     -
     - ``r = rsqrt(var + eps)``
   * - 10
     - Push of ``K`` and ``invS``
     -
   * - 28
     -
     - Push of ``mean`` (+0 for RMSNORM) and ``r``

A SOFTMAX row leaves at the output of the reciprocal and a norm row after
the reciprocal square root. The opcode is fixed for a command, so rows
still leave in order. RMSNORM arrives with ``S1 = +0``, so ``m1`` and ``q``
are +0 and the variance step returns ``m2`` unchanged. During a norm command the
reciprocal unit takes L, converted by ``cmx_fp_from_fixed`` at scale 40,
and its settled output is held as ``invL``. An assertion checks that no
norm row arrives within the 15 cycles that this takes after
``cmd_start``. ``eps`` is decoded once without flushing.

3.5 Statistics FIFO
-------------------

The FIFO holds ``stats_slots`` (64) entries of ``cmx_vec_stats_t``, 71 bits
each, 4,544 bits in all, so it is a ``cmx_ram_fifo`` on two columns of
``fakeregfile_64x64``. ``ready_valid`` pulses one cycle after the push,
when the entry can be read, with ``ready_err`` set for a row whose
statistics pass saw a read error. From the pop of a row's last beat at
response FIFO A, ``ready_valid`` follows 49 cycles later for SOFTMAX and
54 for the norms. The sequencer
holds a slot for every row from the cycle its port A job is formed, which
comes before its first statistics read, to the pop of its statistics, so a
push always finds room, which an assertion checks.

The storage of the statistics path is listed in the following table.

.. list-table:: Statistics path storage
   :header-rows: 1
   :widths: 30 12 18 40

   * - Storage
     - Entries
     - Placement
     - Contents
   * - Unpack output queue (``cmx_fifo``), per instance
     - 2
     - Flops
     - ``cmx_vec_slice_t``
   * - Row flag FIFO (``cmx_fifo``)
     - 36
     - Flops
     - Row index, error and NaN flags, ``cmd_last``, ``x0``
   * - Statistics FIFO (``cmx_ram_fifo``)
     - 64
     - ``fakeregfile_64x64``, two columns
     - ``cmx_vec_stats_t``

3.6 Verification
----------------

``dv/unit/tb_cmx_vec_stats.sv`` drives unpack A, ``cmx_vec_stats`` and
``cmx_vec_rowmath`` with tags and beats under random stalls, random pops of
the statistics FIFO and a sequencer's slot limit. A C reference
(``dv/unit/cmx_vec_stats_ref.c``) written from the numerics section of the
specification computes each row in exact integer arithmetic, and the
bench compares every row's error, NaN and empty flags, statistics and
ready pulse, and each command's counts, bit for bit. A second unpack
instance takes the same streams behind a random credit, with parameter
beats in front, and must give the same slices. The directed commands
cover rising ceilings in BF16 and E4M3, inputs of 1.5 x 2^127 under both
signs of c, rows of -inf, a negative causal offset with empty rows, short
rows that leave lanes without terms, a NaN in the first or last element
under each policy, constant rows with ``eps = 0``, LAYERNORM rows far from
zero, read errors and a flush in mid-command. Sixty random commands
follow.

4 Output path
=============

The output path turns the port B slices of a row into result beats. It
contains ``cmx_vec_out`` with its sixteen ``cmx_vec_out_lane`` instances and
the output buffer, the parameter buffer ``cmx_vec_params`` on the one-port
RAM wrapper ``cmx_ram_1p``, and ``cmx_vec_writer``. Nothing in it stalls
except the writer's pack stage, which waits for the write port.

4.1 Output lanes
----------------

Every slice from unpack B is registered at the lane inputs together with
its row statistics. The head of the statistics FIFO is read at the first
slice of a row, held for the later slices, and popped with the row's last
slice or marker. In the same cycle each element gets its result kind:
zero when it lies at or past the kept length ``n_r``, NaN when it is kept
in a NaN row, zero in SOFTMAX when the row has no weight or the element is
not of the finite class, and the computed value otherwise.

The three operations share one fixed-latency chain of units. Multiply by
one and add of -0 return their operand exactly, including the sign of a
zero, so a stage that an operation does not need is filled with one of
them and the result is unchanged. Only exp2 is bypassed, through a delay
line of its latency. The stages are listed in the following table, with
the cycle at which each unit's inputs are presented, counted from the lane
input register.

.. list-table:: Output lane stages
   :header-rows: 1
   :widths: 10 14 26 26 24

   * - Cycle
     - Unit
     - SOFTMAX
     - LAYERNORM
     - RMSNORM
   * - 0
     - ``cmx_fp_mul``
     - ``t = x c``
     - ``x 1``
     - ``x 1``
   * - 3
     - ``cmx_fp_add``
     - ``t - K``
     - ``u = x - mean``
     - ``x + (-0)``
   * - 7
     - ``cmx_fp_exp2``
     - ``e = exp2(t - K)``
     - Delay
     - Delay
   * - 17
     - ``cmx_fp_mul``
     - ``e invS``
     - ``v = u r``
     - ``v = x r``
   * - 20
     - ``cmx_fp_mul``
     - ``y 1``
     - ``w = v gamma``
     - ``y = v gamma``
   * - 23
     - ``cmx_fp_add``
     - ``y + (-0)``
     - ``y = w + beta``
     - ``y + (-0)``
   * - 27
     - Result register
     - Kind applied
     - Kind applied
     - Kind applied

The cycles follow from the latency constants of ``cmx_vec_pkg``
(``OutOffsetStage`` to ``OutLaneLatency``), so the lane output is valid 28
cycles after its input register. The statistics values, the kind bits and
the slice control travel beside the lanes in one shared track. The
operands ``-a`` and ``b`` of the statistics are presented from that track
to all sixteen lanes, and each lane keeps its own copy of the operation
select. Gamma and beta are decoded from BF16 in the lane, with subnormals
flushed.

4.2 Credit loop and output buffer
---------------------------------

Unpack B releases a slice only while ``emit_allow`` is high. A slice holds
a credit from that cycle until the writer pops it from the output buffer,
and ``emit_allow`` is registered from the count of credits held after the
current cycle's issue and pop. At one slice per cycle a slice is held for
30 cycles: the lane input register, the 28 lane cycles and the cycle in
which the buffer presents it. The buffer depth ``out_depth`` (32) therefore
keeps unpack B issuing every cycle while the writer pops every cycle, and
the lanes never hold a result that the buffer cannot take. The margin is
two slices, so a lane that grows by more than two cycles needs a deeper
buffer, which ``cmx_vec_out`` checks at elaboration. When the write
port stalls, the buffer fills and issue stops, without any stall inside
the lanes.

An output slice (``cmx_vec_oslice_t``) is 614 bits, so the buffer of 32
slices is placed in register-file macros through ``cmx_ram_fifo``, 14
columns of ``fakeregfile_32x46``.

4.3 Parameter buffer
--------------------

``cmx_vec_params`` holds 8,192 channels of gamma and of beta, sixteen BF16
channels in a 256-bit word. Each array is a ``cmx_ram_1p`` of 512 words,
built from two ``fakeram7_256x256`` macros that the address MSB selects.
The wrapper registers the bank of the last read to select the macro
output, and falls back to flops for arrays of 4,096 bits or less. The
macro model ``fakeram7_256x256`` follows the pins of the platform macro
(``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``). It
drives ``rd_out`` only in the cycle after a read and returns X after a
write or an idle cycle, so a user that relies on a held output fails in
simulation.

Parameter beats arrive in read order, all gamma words and then, for
LAYERNORM, the beta words, and a local count places them. ``load_done``
pulses one cycle after the last word is written, and ``load_err`` is held
from the first errored beat to the next ``cmd_start`` or ``flush``. The
load completes before the output pass of row 0 starts, so a RAM is never
written and read in the same cycle.

``cmx_vec_out`` reads gamma word ``j / 16`` of a slice in cycle 16 of the
track and beta in cycle 19. The words are registered beside the RAMs
(``VecParamReadLatency`` of 2 cycles) and once more in ``cmx_vec_out``,
where the lanes of an FP32 slice take the upper or lower eight channels,
so the decoded values meet the gamma multiply at cycle 20 and the beta add
at cycle 23.

4.4 Writer
----------

The writer pops a slice only when its four-entry pack FIFO will have room
after the two encoder cycles, so the sixteen ``cmx_fp_encode`` instances
never hold a slice back. The encoded elements are packed at the output
element size, and each half slice carries its count of saturated elements
and a NaN flag. Each encoder has its own copy of the output format.

The pack stage takes one step per cycle and places the slice in its beat
as listed in the following table, where W is the slice width (8 for FP32
input, 16 otherwise).

.. list-table:: Beat layouts
   :header-rows: 1
   :widths: 16 16 18 50

   * - Input
     - Output
     - Layout
     - Slice s
   * - BF16, E4M3
     - FP32
     - Split
     - Beats ``2s`` and ``2s + 1``, one per cycle
   * - BF16, E4M3
     - BF16
     - Full
     - Beat ``s``
   * - BF16, E4M3
     - E4M3
     - Half
     - Half ``s mod 2`` of beat ``s / 2``
   * - FP32
     - FP32
     - Full
     - Beat ``s``
   * - FP32
     - BF16
     - Half
     - Half ``s mod 2`` of beat ``s / 2``
   * - FP32
     - E4M3
     - Quarter
     - Quarter ``s mod 4`` of beat ``s / 4``

A beat is complete when its last part arrives or the row's last slice
does, and its missing parts are zero. A beat that holds a part of a slice
read with an error is not written. Beats at or past ``y_row_beats`` hold
only elements past L and are not written either. After the last slice of
a row, and for a row without reads, the pack stage writes the remaining
beats of the row as zero beats. Every beat below ``y_row_beats`` enables
all its bytes except the last, whose strobe covers ``(L out_bytes) mod
32`` bytes when that is not zero. The address is a running row address,
``y_base`` plus ``y_stride`` per row, plus the beat index.

With BF16 or E4M3 input and a wider output, the last slices of a row can
lie past its final beat. The final beat is then held in the partial beat
registers until the row's last slice, and it is pushed with that slice.
The entry that ends a row therefore always carries the row's last write,
or its dropped last beat.

Every step that ends a beat or a row pushes an entry into a two-entry
write queue. An entry holds the write request, a write bit, the row's
completion, the count of saturated elements in the beat and its NaN flag.
An entry without a write carries the end of a suppressed row or of a row
whose last beat was dropped. ``row_done`` pulses in the cycle the entry
that ends a row leaves the queue, that is in the acceptance cycle of the
row's last write, so a row is reported only after all its beats are
accepted or dropped.

The saturation count and ``NAN_OUT`` take the flags of an entry in the
cycle its write is accepted. Beats that are dropped, or discarded from the
queue by an abort, are never counted. Masked elements and lanes past the
slice width hold +0 from the lanes, so they never count. Under ``halt`` the
writer presents no new write and only keeps a write already presented, and
``idle`` is low only while a write is presented.

5 Arithmetic units
==================

5.1 Conventions
---------------

The arithmetic units ``cmx_fp_*`` compute the internal float operations of
the numerics section of the specification bit for bit. Each is a fixed
pipeline with no valid, enable or reset. Its inputs feed the first stage's
logic directly and its output is a register, so an input applied in cycle c
gives its result in cycle c plus the latency. Callers drive the inputs from
registers and carry their own valid bits beside the pipeline. The latencies
are the ``Fp*Latency`` constants of ``cmx_vec_pkg``, listed in the
following table with the stage contents.

.. list-table:: Arithmetic units
   :header-rows: 1
   :widths: 20 9 71

   * - Unit
     - Latency
     - Stages
   * - ``cmx_fp_add``
     - 4
     - Classes, magnitude order and exponent difference; alignment with
       guard, round and sticky bits and the 28-bit add; leading-zero count
       and normalization; rounding and range
   * - ``cmx_fp_mul``
     - 3
     - Two 24 x 12 partial products and the exponent sum; 48-bit product
       and one-bit normalization; rounding and range
   * - ``cmx_fp_exp2``
     - 10
     - ``floor(d 2^30)`` by a signed shift; ``C2 + Q3`` and the table
       read (2 stages); ``C1 + Q2`` (2); ``Q1`` (2);
       ``Z = TE[i] (2^32 + Q1)`` (2); rounding
   * - ``cmx_fp_recip``
     - 10
     - Seed table; ``E1`` (2); ``Y1`` (2); ``E2`` (2); ``Y2`` (2);
       rounding
   * - ``cmx_fp_rsqrt``
     - 14
     - Exponent parity, seed table; ``Y0^2`` (2); ``H0`` (2); ``Y1`` (2);
       ``floor(Y1^2 / 2^30)`` (2); ``H1`` (2); ``Y2`` (2); rounding
   * - ``cmx_fp_decode``
     - 1
     - Field split, subnormal normalization and classes in one stage
   * - ``cmx_fp_encode``
     - 2
     - Format limits and the denormalizing shift; rounding, saturation
       and packing
   * - ``cmx_fp_ceil``
     - 1
     - Fraction mask and increment in one stage
   * - ``cmx_fp_to_fixed``
     - 2
     - Shift of the significand into the 41-bit magnitude; sign
   * - ``cmx_fp_from_fixed``
     - 3
     - Magnitude of the 60-bit sum; leading-zero count and
       normalization; rounding and range

5.2 Multiplies
--------------

Every integer multiply of exp2, the reciprocal and the reciprocal square
root is a ``cmx_fp_imul``. Its first stage forms two or three partial
products, the largest of 42 x 9, 34 x 13 and 32 x 14 bits, and its second
stage adds them to an addend, or subtracts them from it, and keeps the bits
above a fixed floor point. The floors and subtractions of the specification therefore cost no
stage of their own. Two identities are used to keep one carry chain per
stage:

* ``C2 + Q3`` of exp2 is ``floor((C3 R + C2 2^30) / 2^30)``, so the
  coefficient is the addend of the multiply before it, and likewise
  ``C1 + Q2``.
* ``3 x 2^30 - floor(X Y0^2 / 2^27)`` of the reciprocal square root is
  ``floor((3 x 2^57 + 2^27 - 1 - X Y0^2) / 2^27)``, and ``H1`` is formed
  the same way.

``cmx_fp_newton_round`` rounds ``Y2`` of the reciprocal and the reciprocal
square root to 24 bits and picks the exponent from bit 32. The longest
stages are the three-operand sums of about 64 bits in exp2 and the
reciprocal square root.

5.3 Tables
----------

The three seed tables are constants in the RTL, as listed in the following
table. ``TE`` is written out as a case statement with its formula beside
it. ``TR`` and ``TS`` are built at elaboration by constant functions from
their integer forms, with no real arithmetic.

.. list-table:: Tables
   :header-rows: 1
   :widths: 16 14 18 52

   * - Table
     - Entries
     - Width
     - Integer form
   * - ``TE`` (exp2)
     - 64
     - 32 bits
     - ``round(2^(31 + i / 64))``
   * - ``TR`` (reciprocal)
     - 256
     - 17 bits
     - ``floor((2^27 + 513 + 2 i) / (2 (513 + 2 i)))``
   * - ``TS`` (reciprocal square root)
     - 384
     - 17 bits
     - The y with ``(2 y - 1)^2 (2 i + 1) <= 2^44 < (2 y + 1)^2 (2 i + 1)``

5.4 Interface notes
-------------------

``cmx_fp_to_fixed`` accepts ``|v| < 2^(scale + 1)``, one binade more than
the accumulator needs for the norms, so a SOFTMAX weight of one at its own
scale gives the term ``2^40``. ``cmx_fp_ceil`` returns the canonical NaN
for a NaN and keeps an infinity. Every unit takes a zero with a nonzero
fraction as a zero and produces zeros with a zero fraction only.

5.5 Verification
----------------

Each unit has a Verilator testbench (``dv/unit/tb_cmx_fp_*.sv``) that
drives one input per cycle and compares every result bit for bit with a C
reference (``dv/unit/cmx_fp_ref.c``) written from the specification. The
reference computes add and multiply by exact integer arithmetic, and
exp2, the reciprocal and the reciprocal square root by the steps of the
specification in 128-bit integers, with its tables computed in long
double arithmetic. It also measures each of those three against exact arithmetic,
and a bench fails when a result exceeds the specified bound or an
intermediate value leaves its stated range. The sweeps are listed in the
following table.

.. list-table:: Arithmetic unit sweeps
   :header-rows: 1
   :widths: 22 78

   * - Bench
     - Inputs
   * - add, mul
     - Every pair of 16 special values, ties, exact and near cancellation,
       sums and products at both range limits, random operands with long
       runs of ones and zeros
   * - exp2
     - Special values, the limits 512 and -510 and their neighbours, every
       integer in range, small and full-range arguments
   * - recip, rsqrt
     - Every pattern of the top 19 fraction bits (and both exponent
       parities for rsqrt), the exponent limits; ``+exhaustive`` runs all
       2^23 fractions
   * - decode
     - Every BF16 and E4M3 code with and without flushing, with noise in
       the unused input bits, and FP32 by class
   * - encode
     - Every internal value that BF16 holds exactly, to each format, and
       full significands around the subnormal and saturation limits
   * - ceil, to_fixed, from_fixed
     - Every binary point position, the term and sum limits, random
       values across the scale range

A separate C run of the reference over every fraction of exp2 (2^30
values) and every significand of the reciprocal and reciprocal square
root gave worst errors of 0.515, 0.511 and 0.505 ULP. The ``+exhaustive``
runs of the reciprocal and reciprocal square root benches (2^23 and 2^24
inputs) have passed, but they are not part of ``make test``.

6 Verification
==============

6.1 Functional cover points
---------------------------

The cover points of the test plan sit in ``dv/tb/tb_vec_coverage.sv``, a
module of covergroups that the top-level testbench samples on the clock.
Every bin must be hit by ``make test``. The bins are read from the coverage
file of each run, because ``get_coverage()`` returns 0 in Verilator.

The module works from what the testbench sees. A command is known from its
descriptor read on port A, and it is counted as retired when word 0 of its
status entry is read with the code ``OK`` or ``READ_ERROR``. A descriptor
read is a port A read inside the ring that is not the next statistics beat,
with the ring base taken from the ``RING_BASE`` writes made while
``ENABLE`` is clear. The command
whose first read or write appears at the ports becomes the current one, and
each of its reads is matched in issue order against the beats of section
5.2 of the interface specification. The parameter beats come first on port
B, and the output pass skips the rows whose statistics pass or parameter
load returned an error. A command ends with its last expected write, when a
``RING_HEAD`` read shows its slot retired, or at the ``ENABLE`` write that
follows its abort. A read that starts a queued command also ends it once it
is aborted or has no read left on that port. Only the occupancy bins read
internal nets.

The covergroups and their sampling are listed in the following table.

.. list-table:: Functional cover points
   :header-rows: 1
   :widths: 16 38 46

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_format``
     - Cross of the opcode, ``in_fmt``, ``out_fmt`` and ``nan_policy``
       (54 bins)
     - At each retired command
   * - ``cg_class``
     - Cross of the opcode and the input class NaN, +inf, -inf, subnormal
       and zero (15 bins)
     - For each kept element of a statistics-pass beat answered without an
       error. In SOFTMAX an infinite x takes the sign of ``t = x c``.
   * - ``cg_read_error``
     - Cross of the read kind (descriptor, statistics pass, output pass,
       parameter load) and the position first, middle or last (12 bins)
     - At each response with ``err`` set. For the two passes the first
       beat is beat 0 of the first row that reads and the last beat is the
       last kept beat of the last row. The parameter load runs from the
       first gamma beat to the last parameter beat. The descriptor stream is
       the slots that one ``RING_TAIL`` write queues. Every other beat is a
       middle one, and a stream of one beat is last.
   * - ``cg_abort``
     - Phase of the command at the abort: idle, parameter load, statistics
       pass, output pass, last writes (5 bins)
     - In the handshake cycle of each ``CTRL`` write with ``ABORT`` set,
       unless an earlier abort still holds the command. Idle means that no
       command has traffic, no port A read is open and the last
       ``RING_HEAD`` read equals the last ``RING_TAIL`` write. The load
       lasts until every parameter beat is read, the statistics pass until
       the first output-pass read, and the output pass until every read of
       the command is taken. The last writes follow. An abort between the
       descriptor read of a command and its first data transfer falls in
       no bin.
   * - ``cg_length``
     - L = 1, 1 < L < epb, L a multiple of epb, L with a partial last beat,
       L = 65,536 (5 bins), where epb is the number of input elements in a
       beat
     - At each retired command
   * - ``cg_causal``
     - A row with ``n_r = 0``, with ``0 < n_r < L`` and with ``n_r = L``
       (3 bins)
     - At each retired SOFTMAX command with ``causal`` set, once for each
       kind of row it holds
   * - ``cg_in_place``
     - ``out_bytes`` equal to or below ``in_bytes`` (2 bins)
     - At each retired command with ``in_place`` set and ``y_base`` equal
       to ``x_base``
   * - ``cg_full``
     - Statistics FIFO full, output buffer full under write backpressure,
       and all read credits held on port A and on port B (4 bins)
     - In each cycle in which ``fifo_count`` of ``cmx_vec_rowmath`` is 64,
       ``buffer_count`` of ``cmx_vec_out`` is 32 while a write is presented
       and not accepted, or ``open_q`` of an address generator is 32

In the runs of ``make test-vec`` the tests of the other files hit 122 of
the 126 bins. The tests of ``dv/tests/tests_vec_cover.svh`` add the abort in
idle, descriptor read errors at a middle and at the last slot of a
doorbell, and a parameter-load error on the first gamma beat. They also hit every read error, abort, input
class and occupancy bin on their own, so the plan stays covered when the
other tests change.

6.2 Line and branch coverage
----------------------------

``make coverage`` measures the vector unit beside the matrix engine, from
the coverage files that the ``make test`` runs write. Verilator line and
branch points are counted per source file, and the files are grouped by
name. The vector unit group holds every ``rtl/cmx_vec_*.sv`` and
``rtl/cmx_fp_*.sv``, and the matrix engine group every other file in
``rtl/``. Each group has its own totals and must reach 90% of its lines
and 90% of its branches. The runs that feed the groups are listed in the
following table.

.. list-table:: Coverage runs
   :header-rows: 1
   :widths: 44 56

   * - Runs
     - Files measured
   * - Vector top-level tests (``TESTS_VEC``)
     - The vector unit and the shared modules
   * - ``tb_cmx_vec_out``, ``tb_cmx_vec_writer``, ``tb_cmx_vec_stats``
     - The units and shared modules that each bench builds
   * - Matrix engine tests at DIM 8 and DIM 32, matrix unit benches
     - The matrix engine and the shared modules
   * - Arithmetic benches (``tb_cmx_fp_*``)
     - None, as they are built without coverage

A file's points are summed over every run that contains it and over
every instance of its module, so a point counts as hit when any instance
reaches it (the parameter load of ``cmx_vec_agen`` runs in the port B
instance only). The shared modules (``cmx_cmd_ring``, ``cmx_csr``,
``cmx_fifo``, ``cmx_rd_mux``, ``cmx_ram_1r1w``, ``cmx_ram_fifo``,
``cmx_regfile_model``, ``cmx_reset_sync`` and ``cmx_screen_count``) are
therefore counted once, in the matrix engine group, with the hits of both
blocks. ``cmx_ram_1p``
and ``fakeram7_256x256`` fall in the matrix engine group by name, but only
the vector unit instantiates them, so the vector runs alone measure them.
The arithmetic units are measured through the vector top-level tests and
the two path benches.

The points excluded from the vector unit group are listed in the following
table. Each has its entry and reason in ``dv/coverage_waivers.txt``. An
excluded point that is hit counts as hit, and the report fails on an entry
that matches no unhit point.

.. list-table:: Vector unit exclusions
   :header-rows: 1
   :widths: 40 60

   * - Points
     - Reason
   * - Case items that return from a function (the format shifts of
       ``cmx_vec_seq`` and ``cmx_vec_desc_check``), and ``if`` arms that
       return (maximum and rise functions of ``cmx_vec_stats`` and
       ``cmx_vec_stats_lane``)
     - Verilator 5.052 counts zero for such an arm whatever the stimulus
   * - Seed table functions of ``cmx_fp_recip`` and ``cmx_fp_rsqrt``
     - Run only at elaboration
   * - Shift loops over ``NormRiseDelay`` (``cmx_vec_stats``) and
       ``FpDecodeLatency`` (``cmx_vec_unpack``)
     - At the product latencies the first is zero stages long and the
       second one stage, so the loop body never runs
   * - ``cmx_vec_pkg``
     - Verilator places no points in package functions

Note that the returning arms of the maximum and rise functions hold the
selection logic of the lane combine. Those arms are checked by the
bit-exact comparisons of the statistics bench and the top-level tests, not by
branch coverage.

The report also gives the functional bins of each test plan in ``dv/tb/``
on their own, and fails on a plan with no bins in the data or with an
unhit bin.

The figures that ``make coverage`` measured are given in the following
table.

.. list-table:: Line and branch coverage (``make coverage``)
   :header-rows: 1
   :widths: 22 26 26 26

   * - Group
     - Lines
     - Branches
     - Excluded points
   * - Vector unit
     - 517 of 517 (100%)
     - 332 of 332 (100%)
     - 26
   * - Matrix engine
     - 453 of 455 (99.6%)
     - 482 of 483 (99.8%)
     - 5

Note that the hits on the default arms of the command and fetch state
cases of ``cmx_cmd_ring`` come from one evaluation of the random initial
state before reset, in some seeds only (the fetch state in six vector
runs of seeds 2 and 3). Those arms are counted as hit but are not reached
in operation.

7 Formal proofs
===============

``make formal`` runs the vector unit's proofs beside the matrix engine's,
under the same rules. A proof passes only when its engine returns PASS, a
proof by k-induction passes only when its induction step closes, every
harness starts from reset and lets reset return at any later cycle, and
each harness states its assumptions on the environment as ``assume``
statements. The lane count is fixed at 16 by ``cmx_vec_pkg``, so every
harness has 16 lanes. The make target of each proof is
``make build/formal/<target>.res``.

7.1 Row loop, statistics FIFO and bounds
----------------------------------------

The control proofs instantiate ``cmx_vec_seq`` with
``cmx_csr`` in ``dv/formal/fv_vec_seq.sv``, with 8 ring entries. The row
order and abort proofs run with 4 statistics slots and commands of 1 to 5
rows, and the slot and row bound proofs with 2 slots and 1 to 3 rows, so
that in both sizes a command has more rows than slots. The statistics FIFO proof
instantiates ``cmx_vec_rowmath`` with 4 slots in
``dv/formal/fv_vec_rowmath.sv``. Each proof can be run alone with the make
target in the table. The proofs are listed in the following table.

.. list-table:: Vector unit formal proofs of the row loop and statistics FIFO
   :header-rows: 1
   :widths: 30 12 11 25 11 11

   * - Property
     - Module
     - Proof kind and depth
     - Assumptions
     - SVA twin
     - Make target
   * - Each pass takes the rows of an accepted command in row order, each
       once, with ``last`` on the final row and none past it. A port B row
       follows its ready pulse and, for the norms, ``load_done``, and has
       ``skip`` set exactly when its statistics or the parameter load saw a
       read error. No job is presented outside a started command. The loop
       ends once, after as many row completions as the command has rows.
       A started command retires only after its loop end or an abort, and
       every accepted command gets one status entry and retires once
     - ``cmx_vec_seq``, ``cmx_csr``
     - PDR, unbounded
     - A, B, C, D
     - ``cmx_vec_seq_sva``
     - ``build/formal/vec_seq_rows.res``
   * - A statistics slot is taken by each port A job and freed by each pop,
       never past ``stats_slots``. Rows sent to row math and not yet
       popped stay within the FIFO depth. Every slot is back and every row
       was formed once at the loop end. After a flush the slot and ready
       counts, the statistics error FIFO and the row jobs are empty
     - ``cmx_vec_seq``, ``cmx_csr``
     - PDR, unbounded
     - A, B, C, D
     - ``cmx_vec_slots_sva``
     - ``build/formal/vec_stats_slots.res``
   * - Every push into the statistics FIFO finds room, each push gives one
       ready pulse, a pop always finds an entry, and the FIFO holds the
       pushed rows not yet popped. After a flush the row math pipeline and
       the FIFO are empty and no ready pulse follows
     - ``cmx_vec_rowmath``
     - k-induction, depth 12 (closes)
     - E
     - ``cmx_vec_slots_sva``
     - ``build/formal/vec_stats_fifo.res``
   * - ``ABORT_DONE`` follows the abort within 110 cycles
     - ``cmx_vec_seq``, ``cmx_csr``
     - PDR, unbounded
     - C, F
     - ``cmx_abort_sva`` bound into ``cmx_vec_top``
     - ``build/formal/vec_abort_bound.res``
   * - With ports that do not stall, a row is done within 40 cycles of
       its port A job, and the loop of a command ends within 60 cycles of
       its start
     - ``cmx_vec_seq``, ``cmx_csr``
     - Bounded, 80 cycles
     - A, B, C, D, G
     - ``cmx_vec_row_bound_sva``
     - ``build/formal/vec_row_bound.row.res``,
       ``build/formal/vec_row_bound.command.res``

The assumptions are the following. The first five describe the units
around the sequencer and row math as their own contracts describe them,
and only F and G are timing.

* A. The datapath keeps row order. A ready pulse comes only for a row
  whose port A job was taken, a pop only for a row whose port B job was
  taken, and a row done only for a popped row. The row done of the row
  whose port B job carried ``last`` has ``cmd_last`` set, and no other.
  Nothing comes back between a flush or a command start and the next job.
  The order through the address generators, the statistics path and the
  output path is not proved, and one pop per port B row is the contract of
  ``cmx_vec_out``.
* B. ``load_done`` pulses once per norm command after the parameter load
  job is taken, and ``load_err`` rises only between that and
  ``load_done`` and stays set until the next command start or flush.
* C. Validation is replaced by its five-stage timing with a free verdict,
  and the descriptor read is answered once, no earlier than the next
  cycle. A descriptor that is read without error has 1 to 5 rows (1 to 3
  in the slot and row bound proofs), since validation rejects a zero row
  count and the proofs run at those sizes. The abort bound leaves the row
  count and the datapath pulses free.
* D. The address generators take jobs whenever they like, and the idle
  reports of the read ports and the writer are free.
* E. Row math sees the sequencer's slot limit as an assumption: rows
  entering it and not yet popped never exceed ``stats_slots``, a row is
  popped only after its ready pulse, and a command starts only once every
  row of the previous one is popped. The slot proof proves the first and
  the last of these for the sequencer, and the row order proof that a
  port B row follows its ready pulse.
* F. The scratchpad takes a presented request within 8 cycles and answers
  a read within 32 cycles of taking it, and the read ports and the writer
  report idle from 90 cycles after ``halt`` rises until the flush, as in
  the matrix engine's abort proof. This port drain time is argued, not
  proved.
* G. No abort is taken. Each address generator takes a presented job
  within 2 cycles. The oldest row waiting for its ready pulse gets it
  within 8 cycles, the oldest row waiting for its pop gets it within 4 and
  the oldest popped row its row done within 4, each counted from the
  later of its own event and the previous row's. ``load_done`` follows
  the parameter load job within 8 cycles. These are small stand-ins for
  the real latencies, so the bound says that the sequencer never waits
  without a cause, not how long a row takes in the product.

The SVA twins are bound into every simulation build of the vector unit
(``VEC_BIND_SRC`` of ``dv/tests.mk``). They check the same properties
against the real datapath, so assumptions A, B and E are exercised there
rather than assumed, and the error flags of the rows wait in a queue
instead of a fixed array. The abort twin is the matrix engine's checker
bound into ``cmx_vec_top`` with the proved bound of 110 cycles. It applies
the bound only to aborts whose ports met the stall limits of F, and it
does not check the port drain time of F itself.

The row bound proof is bounded because PDR had not closed on the age
counters after 17 minutes. It covers every trace of 80 cycles from reset,
so a command is covered in full only if it starts early enough to reach
its bound within them. A row is timed from its port A job, so the wait for
a free slot before it falls under the command bound. The row bound twin
applies the bound only to rows whose stages all met the latencies of G
since the command started.
A row's ready pulse follows the pop of its last port A beat by 49 cycles
or more (section 3.5), far above the 8 cycles of G, so the twin's
condition never holds in simulation and its bound is checked in the proof
alone.

The FIFO proof is a k-induction, so the harness also asserts the
invariants that make it inductive: the rows in the row math pipeline
equal the rows entered and not yet pushed, the later stages are empty
during SOFTMAX, and the fill levels of the FIFO's RAM and output stage
agree. The statistics FIFO of the product has 64 entries on register-file
macros, and the proof runs the same ``cmx_ram_fifo`` at 4 entries.

7.2 Writer region and credit loops
----------------------------------

The writer and credit proofs drive the inputs of their units with the
contracts of the sections above as assumptions. They are listed in the
following table.

.. list-table:: Vector unit formal proofs of the writer and credits
   :header-rows: 1
   :widths: 26 13 12 23 13 13

   * - Property
     - Module
     - Proof kind and depth
     - Assumptions
     - SVA twin
     - Make target
   * - Every write presented lies in beat b of a row r of the command,
       with r below R and b below ``y_row_beats``, at ``y_base + r
       y_stride + b``, with strobes on exactly the row's bytes of that
       beat. A command that has finished or was flushed leaves nothing in
       the writer
     - ``cmx_vec_writer``
     - k-induction, depth 2 (closes)
     - Validated commands of up to 3 rows of up to 40 elements in every
       format pairing, with any 16-bit ``y_base`` and ``y_stride``. A
       command starts after the last row of the previous one is done or
       after a flush. Rows arrive in order, a read row as the slices of
       its first 1 to all beats, a suppressed or unread row as one marker.
       Error bits, write ready, ``halt`` and ``flush`` are free
     - ``cmx_vec_writer_sva``, and the command start assertion of
       ``cmx_vec_writer``
     - ``vec_writer_region``
   * - Reads open plus responses queued never pass the credits, no
       response meets a full response FIFO, the credit count equals the
       reads open plus responses queued, and a flush finds no read open
       and leaves every credit returned
     - ``cmx_vec_agen`` with ``cmx_rd_mux`` and the response FIFO
     - PDR, unbounded, at 4. k-induction, depth 2 (closes), at 32
     - ``rd_outstanding`` and ``rsp_depth`` of 4 on port A, with the
       descriptor reads ahead, and on port B, with the parameter load.
       Both of 32 on port B. Jobs, tag room, port handshakes, stray
       responses and pops are free. A flush comes only under ``halt``
       with the read port idle
     - ``cmx_vec_rd_credit_sva`` (both ports)
     - ``vec_read_credit.port_a``, ``vec_read_credit.port_b``,
       ``vec_read_credit_full``
   * - Unpack B issues a slice only with a credit, the lanes never push
       into a full output buffer, the writer sees no slice that was not
       issued, the credit count equals the slices held, and a flush
       returns every credit
     - ``cmx_vec_unpack`` (instance B) with ``cmx_vec_out``
     - k-induction, depth 3 (closes)
     - Product configuration (``out_depth`` 32, 28 lane cycles). Tags,
       beats, statistics, write ready, the command and ``flush`` are free
       in every cycle
     - ``cmx_vec_out_credit_sva``
     - ``vec_out_credit``

``vec_writer_reach`` runs the writer harness in cover mode. It must reach,
within 16 cycles of reset, a write of the third row with a partial strobe,
a write of a second command, a write of a command started after an abort
flush, a suppressed row that ends on a write, and a held final beat, so
the assumptions of the writer proof leave those cases open.

The writer proof leaves slice values free, so the encoders, the beat data
and the saturation and NaN counts are outside the cone of its properties,
and the script removes them before the proof. The harness lists the
candidate rows and beats of a write and compares each with the write.
Bounded runs of the property alone stalled after a dozen cycles, short of
one full command, so the proof carries helper invariants: the slices in
flight, from the writer's position through the pack FIFO, the encoder
stages and the offered slice to the next slice of the stream, follow each
other in row and slice order. The row address is the base of the writer's
row, the write queue holds only writes inside the region, the row ends in
the queue make up the difference between the writer's row count and the
rows done, and the registered command fields match the command outside
its start cycle.

The read credit proof takes the credit return from the response FIFO pop,
as ``cmx_vec_top`` wires it, and that wiring is checked by the SVA twin
only. The proof covers a configuration in which ``rd_outstanding`` is at
most ``rsp_depth``. Nothing checks that relation at elaboration, and a
response FIFO smaller than the credits overflows. PDR did not close at the
product sizes of 32 within a few minutes, so the proof at 32 carries
invariants: the generator's reads open are the mux's open count plus an
answer in its output register, the request and skid registers lie inside
that count, and the response FIFO's RAM words, pending read and output
stage add up to its fill. Port A at 32 would also need the contents of the
mux's index FIFO, and its induction did not close in the time a proof is
given here, so port A is proved at 4 only. The routing of that FIFO is
proved by ``rd_mux_order``.

The output credit proof carries the invariants that the credits held are
the slices in the lane track plus the buffer fill, that ``emit_allow`` is
high only below the depth, and that the buffer's RAM words, pending read
and output stage add up to its fill.

Each property is also a concurrent assertion in a checker under
``dv/bind``, compiled into every simulation build of the vector unit. The
writer checker computes the row and beat of each write by division, and
the credit checkers count reads, responses and slices at the ports of the
units and compare the design's own credit counts with them.
