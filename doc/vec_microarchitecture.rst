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

3 Statistics path
=================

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
   * - 13
     - ``cmx_fp_mul``
     - ``e invS``
     - ``v = u r``
     - ``v = x r``
   * - 16
     - ``cmx_fp_mul``
     - ``y 1``
     - ``w = v gamma``
     - ``y = v gamma``
   * - 19
     - ``cmx_fp_add``
     - ``y + (-0)``
     - ``y = w + beta``
     - ``y + (-0)``
   * - 23
     - Result register
     - Kind applied
     - Kind applied
     - Kind applied

The cycles follow from the latency constants of ``cmx_vec_pkg``
(``OutOffsetStage`` to ``OutLaneLatency``), so the lane output is valid 24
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
26 cycles: the lane input register, the 24 lane cycles and the cycle in
which the buffer presents it. The buffer depth ``out_depth`` (32) therefore
keeps unpack B issuing every cycle while the writer pops every cycle, and
the lanes never hold a result that the buffer cannot take. When the write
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

``cmx_vec_out`` reads gamma word ``j / 16`` of a slice in cycle 12 of the
track and beta in cycle 15. The words are registered beside the RAMs
(``VecParamReadLatency`` of 2 cycles) and once more in ``cmx_vec_out``,
where the lanes of an FP32 slice take the upper or lower eight channels,
so the decoded values meet the gamma multiply at cycle 16 and the beta add
at cycle 19.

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

Every step that ends a beat or a row pushes an entry into a two-entry
write queue, which holds the write request, a write bit and the row's
completion. An entry without a write carries the end of a suppressed row,
of a row whose last beat was dropped, or of a row whose last slice lies
past L. ``row_done`` pulses in the cycle the entry that ends a row leaves
the queue, that is in the acceptance cycle of the row's last write, so a
row is reported only after all its beats are accepted or dropped.

The saturation count and ``NAN_OUT`` add the flags of the written beats
only. Masked elements and lanes past the slice width hold +0 from the
lanes, so they never count. Under ``halt`` the writer presents no new
write and only keeps a write already presented, and ``idle`` is low only
while a write is presented.

5 Arithmetic units
==================
