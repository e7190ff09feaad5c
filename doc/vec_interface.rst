==============================================
Coot-MXE Vector Unit Interface Specification
==============================================

1 Design
========

The vector unit (``cmx_vec_top``) runs row-wise softmax, LayerNorm and
RMSNorm over rows of FP32, BF16 or E4M3 values held in the 2 MiB
scratchpad, and writes FP32, BF16 or E4M3 results. It is the companion block
of the matrix engine and is used with or without it. Software drives it as
it drives the matrix engine: 32-byte descriptors in a 64-entry ring in the
scratchpad, doorbells and registers over a 32-bit AXI4-Lite slave, one
status entry per command and an optional interrupt.

Every command makes two passes over each of its R rows of L elements. The
statistics pass reads the row on read port A and reduces it to the row's
statistics. The output pass reads the row again on read port B, combines
each element with the statistics (and, for the norms, with the per-channel
parameters gamma and beta) and writes the result row through the write port.
The statistics pass runs up to 64 rows ahead of the output pass, so both
read ports stream at once.

Arithmetic after the input decode is carried in an internal float with the
FP32 significand and a 10-bit exponent (section 7.1), so no finite input
overflows or underflows before the output conversion. The exponential,
reciprocal and reciprocal square root are defined bit for bit (sections 7.5
to 7.7), and every reduction is exact up to stated truncations (section
7.8), so the results are reproducible bit for bit by a reference model.

The block has 16 lanes, set by the ``lanes`` field of its configuration
struct ``cmx_vec_cfg_t``. Sixteen lanes take one BF16 beat per cycle.

2 Ports
=======

2.1 Port list
-------------

The ports of ``cmx_vec_top`` are those of ``cmx_top`` in section 2.1 of the
matrix engine specification (``doc/interface.rst``), with the same names,
payload structs of ``cmx_pkg`` and type parameters. They are listed in the
following table.

.. list-table:: Ports
   :header-rows: 1
   :widths: 22 10 14 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``
     - in
     - logic
     - Clock, 400 MHz target
   * - ``rst_n``
     - in
     - logic
     - Active-low asynchronous reset
   * - ``axil_req``
     - in
     - ``cmx_axil_req_t``
     - AXI4-Lite AW, W, AR channels and B, R ready
   * - ``axil_rsp``
     - out
     - ``cmx_axil_rsp_t``
     - AXI4-Lite AW, W, AR ready and B, R channels
   * - ``irq``
     - out
     - logic
     - Level interrupt, ``|(INT_STATUS & INT_ENABLE)``
   * - ``rd_a_req_valid``, ``rd_a_req_ready``, ``rd_a_req``
     - out, in, out
     - ``cmx_rd_req_t``
     - Read port A request (descriptors and statistics pass)
   * - ``rd_a_rsp_valid``, ``rd_a_rsp``
     - in
     - ``cmx_rd_rsp_t``
     - Read port A response
   * - ``rd_b_req_valid``, ``rd_b_req_ready``, ``rd_b_req``
     - out, in, out
     - ``cmx_rd_req_t``
     - Read port B request (parameter load and output pass)
   * - ``rd_b_rsp_valid``, ``rd_b_rsp``
     - in
     - ``cmx_rd_rsp_t``
     - Read port B response
   * - ``wr_req_valid``, ``wr_req_ready``, ``wr_req``
     - out, in, out
     - ``cmx_wr_req_t``
     - Write port

``cmx_vec_top`` has the parameter ``Cfg`` of type ``cmx_vec_cfg_t``, whose
default ``CmxVecCfgDefault`` is the product configuration, and the type
parameters ``axil_req_t``, ``axil_rsp_t``, ``rd_req_t``, ``rd_rsp_t`` and
``wr_req_t``.

2.2 Port rules
--------------

Sections 2.2 (scratchpad ports), 2.3 (AXI4-Lite slave) and 2.4 (reset) of
the matrix engine specification apply unchanged, with "engine" read as
"vector unit". In particular, responses return in order with no ready, at
most 32 reads are open on one port, a write is complete when accepted, no
write has an all-zero strobe, and no port accepts a transfer while the logic
behind it is in reset. The vector unit reads only ring slots and the beats
of section 5.2.

3 Memory layouts
================

The layouts are listed in the following table. Byte addresses are
``32 x beat + offset``, and ``in_bytes`` and ``out_bytes`` are 4 for FP32,
2 for BF16 and 1 for E4M3.

.. list-table:: Memory layouts
   :header-rows: 1
   :widths: 18 82

   * - Array
     - Location of element
   * - X
     - Element j of row r at byte ``32 (x_base + r x_stride) + j in_bytes``
   * - Y
     - Element j of row r at byte ``32 (y_base + r y_stride) + j out_bytes``
   * - Gamma
     - Channel j, BF16, at byte ``32 p_base + 2 j``
   * - Beta
     - Channel j, BF16, at byte ``32 (p_base + ceil(L / 16)) + 2 j``
       (LAYERNORM only)
   * - Ring
     - Slot s at beat ``RING_BASE + s``, 64 slots of one beat

Every row starts on a beat. A row of X spans ``x_row_beats =
ceil(L in_bytes / 32)`` beats and a row of Y ``y_row_beats =
ceil(L out_bytes / 32)`` beats. The parameter rows span ``p_beats =
ceil(L / 16)`` beats each. Multi-byte values are little-endian.

4 Descriptor
============

4.1 Layout
----------

A descriptor is one beat of eight 32-bit words, word 0 in bytes 0 to 3. Its
fields are listed in the following table. Every bit not listed is reserved
and must be zero.

.. list-table:: Descriptor fields
   :header-rows: 1
   :widths: 8 10 18 64

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 3:0
     - ``opcode``
     - 1 SOFTMAX, 2 LAYERNORM, 3 RMSNORM
   * - 0
     - 5:4
     - ``in_fmt``
     - Input format: 0 FP32, 1 BF16, 2 E4M3
   * - 0
     - 7:6
     - ``out_fmt``
     - Output format, same encoding
   * - 0
     - 8
     - ``nan_policy``
     - 0 propagate, 1 zero (section 7.12)
   * - 0
     - 9
     - ``in_place``
     - Permits Y to equal X (section 6.5)
   * - 0
     - 10
     - ``irq_en``
     - Sets ``CMD_DONE`` at retirement
   * - 0
     - 11
     - ``causal``
     - SOFTMAX only: apply the causal mask
   * - 0
     - 31:14
     - ``mask_offset``
     - SOFTMAX with ``causal`` only: signed 18-bit offset m. Element j of
       row r is kept when ``j <= r + m``.
   * - 1
     - 16:0
     - ``rows``
     - R, 1 to 65,536
   * - 2
     - 16:0
     - ``len``
     - L, 1 to 65,536 for SOFTMAX, 1 to 8,192 for the norms
   * - 3
     - 15:0
     - ``x_base``
     - Beat address of row 0 of X
   * - 3
     - 31:16
     - ``x_stride``
     - Row stride of X in beats
   * - 4
     - 15:0
     - ``y_base``
     - Beat address of row 0 of Y
   * - 4
     - 31:16
     - ``y_stride``
     - Row stride of Y in beats
   * - 5
     - 15:0
     - ``p_base``
     - Norms only: beat address of the gamma row
   * - 6
     - 31:0
     - ``scale``
     - SOFTMAX only: FP32 base-2 scale c
   * - 7
     - 31:0
     - ``eps``
     - Norms only: FP32 epsilon

A field marked "only" for some opcodes is reserved for the others, so
``eps`` and ``p_base`` are reserved for SOFTMAX, ``scale``, ``causal`` and
``mask_offset`` for the norms, and ``mask_offset`` for SOFTMAX without
``causal``. The reserved bits are word 0 bits 13:12, word 1 bits 31:17,
word 2 bits 31:17 and word 5 bits 31:16, plus the fields that the opcode
does not use.

5 Command execution
===================

5.1 Operations
--------------

The three operations are listed in the following table. Section 7 gives
the arithmetic bit for bit.

.. list-table:: Operations
   :header-rows: 1
   :widths: 16 84

   * - Opcode
     - Result for element j of a row x
   * - SOFTMAX
     - ``y_j = 2^(t_j - K) / S`` with ``t_j = c x_j``, ``K`` the ceiling of
       the row maximum of t and ``S`` the sum of ``2^(t_i - K)`` over the
       kept elements. Masked elements write +0.
   * - LAYERNORM
     - ``y_j = (x_j - mean) r gamma_j + beta_j`` with
       ``r = 1 / sqrt(var + eps)``
   * - RMSNORM
     - ``y_j = x_j r gamma_j`` with ``r = 1 / sqrt(mean(x^2) + eps)``

5.2 Passes and reads
--------------------

For row r, the kept length is ``n_r = clamp(r + m + 1, 0, L)`` for SOFTMAX
with ``causal`` set and ``n_r = L`` otherwise. Element j is kept when
``j < n_r`` and masked otherwise. The row reads the ``ceil(n_r in_bytes /
32)`` beats ``x_base + r x_stride + b`` that hold a kept element, once in
each pass. A beat that holds no kept element is not read in either pass,
and a row with ``n_r = 0`` reads nothing.

The statistics pass reads the rows in order on port A. The output pass
reads a row on port B only after that row's statistics are complete, and
reads the rows in order. The statistics pass runs at most 64 rows ahead of
the output pass. The norms load their parameters on port B before the
output pass of row 0: the ``p_beats`` gamma beats ``p_base + i`` in order,
then for LAYERNORM the ``p_beats`` beta beats ``p_base + p_beats + i``.
The statistics pass runs during the load. Beats of one pass are read in
increasing order, row by row. The order between the two ports is free.

5.3 Writes
----------

Each row writes its ``y_row_beats`` beats ``y_base + r y_stride + b`` in
increasing b, and the rows are written in order. A beat holds
``32 / out_bytes`` elements. The strobe of a beat enables the bytes of the
elements below L, so the last beat of a row has its bytes past element
``L - 1`` disabled. Masked elements below L are written as +0, including
the beats that the row did not read. A suppressed row (section 10.1) writes
nothing, and an output beat dropped for a read error is not written.

A command retires only after every write of its rows has been accepted or
dropped (section 9).

6 Validation
============

6.1 Order and timing
--------------------

Every descriptor is validated before any access beyond its own descriptor
read. A descriptor that fails retires at once with the first failing code
in the order of the following table. The timing is that of the matrix
engine (its section 6.1 and section 12 of this specification): a malformed
descriptor retires no later than 16 cycles after it reaches the ring head.

.. list-table:: Validation codes in precedence order
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Condition
   * - 0x10
     - ``BAD_OPCODE``
     - ``opcode`` is not 1, 2 or 3
   * - 0x11
     - ``BAD_FORMAT``
     - ``in_fmt`` or ``out_fmt`` is 3
   * - 0x12
     - ``BAD_RESERVED``
     - A reserved bit of section 4.1 is set
   * - 0x13
     - ``BAD_DIM``
     - R or L is zero or above its limit (section 4.1)
   * - 0x16
     - ``BAD_FIELD``
     - A value field is illegal (section 6.2)
   * - 0x14
     - ``BAD_REGION``
     - A region ends past the scratchpad, or a stride is below its row
       length (section 6.3)
   * - 0x15
     - ``BAD_OVERLAP``
     - Y overlaps another region (section 6.4)

6.2 Value fields
----------------

For SOFTMAX, ``scale`` must be a normal FP32 value (biased exponent 1 to
254) of either sign, so zero, a subnormal, an infinity or a NaN is
``BAD_FIELD``. For the norms, ``eps`` must have its sign bit clear and a
biased exponent below 255, so a negative value, -0, an infinity or a NaN is
``BAD_FIELD``. A subnormal ``eps`` is legal and is taken at its exact
value.

6.3 Regions
-----------

A region is the beat interval ``[base, end)``, computed exactly. The regions
are listed in the following table.

.. list-table:: Regions
   :header-rows: 1

   * - Region
     - base
     - end
   * - X
     - ``x_base``
     - ``x_base + (R - 1) x_stride + x_row_beats``
   * - Y
     - ``y_base``
     - ``y_base + (R - 1) y_stride + y_row_beats``
   * - P (norms)
     - ``p_base``
     - ``p_base + p_beats`` for RMSNORM, ``p_base + 2 p_beats`` for
       LAYERNORM
   * - Ring
     - ``RING_BASE``
     - ``RING_BASE + 64``

``BAD_REGION`` is reported when the end of X, Y or P is above 65,536, or
when R is above 1 and ``x_stride`` is below ``x_row_beats`` or ``y_stride``
is below ``y_row_beats``. The causal mask does not shrink a region.

6.4 Overlap
-----------

Overlap compares the beat intervals of section 6.3, whether or not the
bytes that the command accesses meet. Intervals that only touch do not
overlap. ``RING_BASE`` is taken as it is when the descriptor is validated.
Y overlapping P or the ring is ``BAD_OVERLAP``. Y overlapping X is
``BAD_OVERLAP`` except in the in-place case of section 6.5. Any overlap
among X, P and the ring is allowed.

6.5 In place
------------

Y may overlap X only when all of these hold: ``in_place`` is set,
``y_base`` equals ``x_base``, ``y_stride`` equals ``x_stride`` and
``out_bytes`` is at most ``in_bytes``. The result then equals the result
computed from the original X. The ``in_place`` bit has no other effect.

7 Numerics
==========

7.1 Internal float
------------------

Every value after the input decode is an internal float of 34 bits: a sign
s, a 10-bit biased exponent E and a 23-bit fraction F, bias 511. The
encodings are listed in the following table.

.. list-table:: Internal float encodings
   :header-rows: 1

   * - E
     - F
     - Value
   * - 0
     - any
     - Zero of sign s. The unit produces F = 0 only.
   * - 1 to 1022
     - any
     - ``(-1)^s (1 + F / 2^23) 2^(E - 511)``
   * - 1023
     - 0
     - Infinity of sign s
   * - 1023
     - not 0
     - NaN. The unit produces s = 0, F = 0x400000 only.

There are no subnormals. The smallest magnitude is ``2^-510`` and the
largest ``(2 - 2^-23) 2^511``.

Rounding a real value v to the internal float (written ``round(v)``) takes
the nearest value with a 24-bit significand, ties to the even significand,
with an unbounded exponent. A rounded magnitude of ``2^512`` or more gives
infinity of the sign of v, and a rounded magnitude below ``2^-510`` gives
zero of the sign of v. Finite inputs of a command never reach the upper
limit. The SOFTMAX output multiply of section 7.9 is the only operation that
can fall below the lower one, and its exact result is then far below half
the smallest subnormal of every output format, so the output is unchanged.

7.2 Add and multiply
--------------------

Add and multiply return ``round`` of the exact result of their finite
operands. An exact sum of zero is +0, except that (-0) + (-0) is -0. The
special cases are listed in the following table.

.. list-table:: Special operands
   :header-rows: 1
   :widths: 40 60

   * - Operands
     - Result
   * - A NaN operand
     - NaN
   * - inf + (-inf)
     - NaN
   * - inf + finite, inf + inf of one sign
     - That infinity
   * - inf x nonzero finite or inf
     - Infinity, sign the XOR of the signs
   * - 0 x inf
     - Zero, sign the XOR of the signs. This departs from IEEE 754 so that
       a zero deviation times an infinite r is zero (section 7.10).

Subtraction ``a - b`` is ``a + (-b)``.

7.3 Input decode
----------------

FP32 and BF16 inputs keep their value, except that a subnormal becomes zero
of the same sign (it is counted, section 7.12). E4M3 inputs (bias 7,
``S.1111.111`` is NaN, no infinity) keep their value, subnormals included,
and an E4M3 subnormal is counted but not flushed. Every NaN decodes to the
internal NaN. Gamma and beta are BF16 and decode like a BF16 input, but
their subnormals are not counted. ``scale`` and ``eps`` decode exactly,
a subnormal ``eps`` included.

7.4 Output encode
-----------------

A result is converted once to the output format, rounding to nearest with
ties to even. The output formats have subnormals, which are produced with
the same rounding. A NaN becomes the quiet NaN of the format: 0x7FC00000
for FP32, 0x7FC0 for BF16 and 0x7F for E4M3. An infinity or a finite value
whose rounded magnitude is above the largest finite value of the format
becomes that largest value with the sign of the result (FP32
``(2 - 2^-23) 2^127``, BF16 ``(2 - 2^-7) 2^127``, E4M3 448), and counts one
saturation. A NaN is not a saturation. A zero keeps its sign, and a nonzero
value that rounds to zero gives the zero of its own sign.

7.5 exp2
--------

``exp2(d)`` for an internal float d is defined in the following steps. The
special cases are: a NaN gives NaN, +inf and ``d >= 512`` give +inf, -inf
and ``d < -510`` give +0, and a zero gives 1.

1. ``D = floor(d 2^30)``, a signed integer (exact for the limited range).
2. ``n = floor(D / 2^30)``, ``f = D - n 2^30`` (``0 <= f < 2^30``),
   ``i = floor(f / 2^24)`` (6 bits) and ``R = f mod 2^24``.
3. ``Q3 = floor(C3 R / 2^30)``, ``Q2 = floor((C2 + Q3) R / 2^30)``,
   ``Q1 = floor((C1 + Q2) R / 2^30)`` and ``P = 2^32 + Q1``, with
   ``C1 = 2977044472`` (0xB17217F8), ``C2 = 1031764991`` (0x3D7F7BFF) and
   ``C3 = 238388332`` (0x0E35846C), which are ``ln 2``, ``(ln 2)^2 / 2`` and
   ``(ln 2)^3 / 6`` times ``2^32`` rounded to the nearest integer.
4. ``Z = TE[i] P`` with the table ``TE[i] = round(2^(i / 64) 2^31)`` for
   i from 0 to 63 (rounded to the nearest integer). Z lies in
   ``[2^63, 2^64)``.
5. The significand is ``Z`` rounded to its top 24 bits, to nearest with
   ties to even. A carry out of the rounding gives significand 1 and adds
   one to n.
6. The result is ``significand x 2^n``, which is +inf when n is 512 and +0
   when n is below -510.

The result lies within 0.53 units in the last place (ULP, of the 24-bit
significand) of ``2^d``. Steps 2 to 5 are within 0.515 ULP of ``2^(D /
2^30)`` for every f, and the floor of step 1 adds up to 0.011 ULP. Every use
of exp2 in this unit has ``d <= 0``.

7.6 Reciprocal
--------------

``recip(v)`` for an internal float v of significand ``M`` (24 bits,
``2^23 <= M < 2^24``) and unbiased exponent e is defined in the following
steps. A NaN gives NaN, a zero gives infinity and an infinity gives zero,
each with the sign of v.

1. ``Y0 = TR[floor(M / 2^15) mod 256]`` with
   ``TR[i] = round(2^25 / (256 + i + 0.5))``.
2. ``E1 = 2^41 - M Y0`` and ``Y1 = floor(Y0 E1 / 2^27)``.
3. ``E2 = floor((2^54 - M Y1) / 2^22)`` and ``Y2 = floor(Y1 E2 / 2^29)``.
   ``Y2`` approximates ``2^55 / M`` and lies in ``(2^31, 2^32]``.
4. If ``Y2 >= 2^32`` the significand is ``Y2`` rounded to its top 24 of 33
   bits and the exponent is ``-e``. Otherwise it is ``Y2`` rounded to its
   top 24 of 32 bits and the exponent is ``-e - 1``. Rounding is to nearest
   with ties to even, and a carry adds one to the exponent.

The sign is that of v. The result lies within 0.52 ULP of ``1 / v``.

7.7 Reciprocal square root
--------------------------

``rsqrt(v)`` for an internal float v of significand ``M`` and unbiased
exponent e is defined in the following steps. +0 and -0 give +inf, +inf
gives +0, and a NaN or a negative nonzero value gives NaN.

1. If e is even, ``X = M`` and ``h = e``. If e is odd, ``X = 2 M`` and
   ``h = e - 1``. X lies in ``[2^23, 2^25)`` and ``v = X 2^(h - 23)``.
2. ``Y0 = TS[floor(X / 2^16)]`` with
   ``TS[i] = round(2^17 / sqrt((i + 0.5) / 128))`` for i from 128 to 511.
3. ``H0 = 3 x 2^30 - floor(X Y0^2 / 2^27)`` and
   ``Y1 = floor(Y0 H0 / 2^17)``.
4. ``H1 = 3 x 2^32 - floor(X floor(Y1^2 / 2^30) / 2^23)`` and
   ``Y2 = floor(Y1 H1 / 2^32)``. ``Y2`` approximates
   ``2^32 / sqrt(X / 2^23)`` and lies in ``(2^31, 2^32]``.
5. The significand is rounded from ``Y2`` as in step 4 of section 7.6, and
   the exponent is ``-h / 2`` when ``Y2 >= 2^32`` and ``-h / 2 - 1``
   otherwise, plus one for a rounding carry.

The result is positive and lies within 0.51 ULP of ``1 / sqrt(v)``.

7.8 Row accumulators
--------------------

Each lane reduces its elements into a scaled accumulator, a pair of a
scale exponent k and a signed integer A whose value is ``A 2^(k - 40)``.
The lanes are then combined exactly. Element j of a row goes to lane
``j mod 16``, or ``j mod 8`` for FP32 input, and a lane takes its elements
in increasing j.

A scaled accumulator starts empty with ``A = 0``. A term v, an internal
float, is added as follows. A zero term changes nothing.

1. The term's scale is ``kv = ev + 1`` for the norms, where ev is the
   unbiased exponent of v, so that ``|v| < 2^kv``. For SOFTMAX the term
   stands for ``e 2^k'``, with e and k' of section 7.9, so its scale is k'
   and ``T = floor(e 2^40)``, which is ``2^40`` when e is one.
2. The new scale is ``k' = kv`` for an empty accumulator and
   ``k' = max(k, kv)`` otherwise, and the rise is
   ``min(k' - k, 63)`` (0 for an empty accumulator).
3. ``A' = floor(A / 2^rise) + T`` with
   ``T = sign(v) floor(|v| 2^(40 - k'))``, so ``|T| <= 2^40``. The floor of
   a negative A is taken toward minus infinity, an arithmetic shift.

At row end the lanes are combined. K is the largest k of the lanes that
took a term, and the row sum is ``Asum = sum over those lanes of
floor(A_l / 2^min(K - k_l, 63))``, an exact integer sum. The row value is
``round(Asum 2^(K - 40))``, or +0 when no lane took a term. A lane holds at
most 8,192 terms (an FP32 SOFTMAX row of 65,536 elements on 8 lanes), so
``|A| <= 2^53`` and ``|Asum| <= 2^56``.

7.9 SOFTMAX
-----------

The scale c is the decoded ``scale``. For each kept element the statistics
pass computes ``t = round(x c)`` (the multiply of section 7.2) and
classifies it (section 7.12). Each lane keeps its own running ceiling
``k_l``: an element of class finite with value t sets
``k' = max(k_l, ceil(t))``, where ``ceil(t)`` is the least integer at or
above t, held exactly as an internal float (-0 is taken as +0). It then
adds to the lane's accumulator the term ``e = exp2(round(t - k'))`` with
scale ``k'`` in the steps of section 7.8, so ``T = floor(e 2^40)``. The
rise ``min(k' - k_l, 63)`` is exact, since both are integers.

At row end ``K`` is the largest ``k_l`` and
``S = round(Asum 2^-40)`` (the lane combine of section 7.8 without the
factor ``2^K``). Row math gives ``invS = recip(S)``. The output pass
computes, for each kept element of class finite,
``y = round(exp2(round(t - K)) invS)`` with t recomputed as in the
statistics pass. A row in which no element took a term (every element
masked, of weight zero or zeroed by the policy) has ``S = 0``: every
element is written as +0 and the row is counted as empty (section 8.1).

7.10 LAYERNORM
--------------

``x0`` is the value of element 0 of the row after the policy of section
7.12. Each lane keeps two accumulators, for ``d = round(x - x0)`` and for
``round(d d)``, giving the row values ``S1`` and ``S2``. ``invL =
recip(L)`` is computed once per command. Row math computes, in this
order:

1. ``m1 = round(S1 invL)``, ``mean = round(x0 + m1)``.
2. ``m2 = round(S2 invL)``, ``q = round(m1 m1)``, ``var = round(m2 - q)``,
   and ``var = +0`` if it is negative or -0.
3. ``r = rsqrt(round(var + eps))``.

The output pass computes ``u = round(x - mean)``, ``v = round(u r)``,
``w = round(v gamma_j)`` and ``y = round(w + beta_j)``. With ``var + eps``
zero, r is +inf, u is zero for every element equal to the mean, and the
rule ``0 x inf = 0`` of section 7.2 makes y equal to ``beta_j`` there.

7.11 RMSNORM
------------

Each lane keeps one accumulator, for ``round(x x)``, giving ``S2``. Row math
computes ``m2 = round(S2 invL)`` and ``r = rsqrt(round(m2 + eps))``, and the
output pass ``v = round(x r)`` and ``y = round(v gamma_j)``.

7.12 Classes, policy and counts
-------------------------------

Every kept element of a beat read without error is classified after the
decode, in the statistics pass, as listed in the following table. Masked
elements are not classified. t is ``x c`` for SOFTMAX, whose sign decides
the class of an infinite x, so a negative c swaps the two infinities.

.. list-table:: Input classes
   :header-rows: 1
   :widths: 30 35 35

   * - Class
     - Propagate policy
     - Zero policy
   * - NaN x
     - Every kept element of the row is written as the quiet NaN. Counted.
     - SOFTMAX: weight zero, written as +0. Norms: x is taken as +0.
       Counted, sets ``NAN_ZEROED``.
   * - SOFTMAX with ``t = +inf``, or an infinite x in a norm
     - As NaN x
     - As NaN x
   * - SOFTMAX with ``t = -inf``
     - Weight zero, written as +0. Not counted.
     - Same
   * - Subnormal x
     - Flushed to zero for FP32 and BF16, kept for E4M3. Counted.
     - Same

The NaN count of a command counts the kept elements of the two NaN classes
in the statistics pass. The subnormal count counts the kept subnormal
elements in the statistics pass. Beats read with an error are neither
classified nor counted. A NaN row writes the quiet NaN at every kept
element (masked elements stay +0), whatever the other elements are.
``NAN_OUT`` is set when a written element is a NaN.

7.13 Error bounds
-----------------

Each operation of sections 7.2 to 7.7 is within the bound listed with it
(0.5 ULP for add, multiply and the decode of a normal value, 0.53 ULP for
exp2, 0.52 ULP for the reciprocal and 0.51 ULP for the reciprocal square
root). The accumulator of section 7.8 truncates each term and each rescale
by less than ``2^(k - 40)``.

A result y is compared with the exact result y* computed from the decoded
inputs (after flushing and the policy) in exact arithmetic. The bounds
are listed in the following table, where ``ulp(y*)`` is the spacing of the
output format at y* (its subnormal spacing below the smallest normal) and
``u = 2^-24``.

.. list-table:: Result error bounds
   :header-rows: 1
   :widths: 16 84

   * - Opcode
     - ``|y - y*|`` is at most
   * - SOFTMAX
     - ``ulp(y*) / 2 + y* (16 u + 2^(2 u (|t_j| + T)) - 1) + 2^-60``,
       where ``T`` is the largest |t| over the kept elements of the row. The
       exponential term is needed because rounding t moves the weight by a
       factor, which is not small once ``u |t|`` is not.
   * - LAYERNORM
     - ``ulp(y*) / 2 + |gamma_j| r* (16 u (|x_j - mean*| + |mean*| + D) (1 +
       M / (var* + eps))) + 4 u |beta_j|``, with ``r* = 1 / sqrt(var* +
       eps)``, ``D`` the largest ``|x_i - x0|`` and ``M`` the mean of
       ``(x_i - x0)^2``
   * - RMSNORM
     - ``ulp(y*) / 2 + 16 u |x_j gamma_j| r*``, with
       ``r* = 1 / sqrt(mean(x^2) + eps)``

Where y* rounds to a value above the largest finite value of the format, y
is that largest value. A NaN row is checked for NaN at every kept element.

8 Registers
===========

8.1 Map
-------

The register map, access types, reset values and the behaviour of
``CTRL``, ``STATUS``, ``RING_BASE``, ``RING_HEAD``, ``RING_TAIL``,
``INT_STATUS``, ``INT_ENABLE``, the counters and the status table are those
of section 8 of the matrix engine specification, with the differences
listed in the following table.

.. list-table:: Registers that differ from the matrix engine
   :header-rows: 1
   :widths: 10 20 10 60

   * - Offset
     - Name
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - 0x434D5601
     - Vector unit identifier
   * - 0x004
     - ``CONFIG``
     - 0x40204010
     - Lanes (16) in bits ``[7:0]``, ring size (64) in ``[15:8]``, open-read
       limit per port (32) in ``[23:16]``, statistics FIFO rows (64) in
       ``[31:24]``
   * - 0x054
     - ``CNT_SUPPRESSED``
     - 0
     - Sum of the suppressed rows
   * - 0x05C
     - ``CNT_EMPTY_ROWS``
     - 0
     - SOFTMAX rows written as zeros because no element had weight,
       suppressed rows excluded. Counts a row from the second cycle after
       its last write is accepted.

``CNT_NANS``, ``CNT_SUBNORMALS`` and ``CNT_SATURATIONS`` add the counts of
the status entry. ``CNT_BUSY_CYCLES`` is as in the matrix engine.

8.2 Status entry
----------------

The status entry has the layout of section 9.2 of the matrix engine
specification. Word 0 bits ``[31:16]`` hold the suppressed rows, saturating
at 0xFFFF. The flags are ``NAN_ZEROED`` (8), ``NAN_OUT`` (9),
``SATURATED`` (10), ``SUPPRESSED`` (11) and ``EMPTY_ROW`` (12), which is set
when the command wrote an empty row. Word 1 is the NaN count, word 2 the
subnormal count and word 3 the saturation count, each saturating. The
saturation count counts written elements (section 7.4).

9 Command flow
==============

Ring, doorbells, acceptance, descriptor prefetch, retirement, the status
table, the status codes and the interrupt causes are those of section 9 of
the matrix engine specification. A command retires after the last write of
its last row has been accepted or dropped. Its code is ``OK`` when no row
was suppressed and ``READ_ERROR`` otherwise. ``DESC_READ_ERROR``,
``ABORTED`` and the validation codes are as in the matrix engine, with
``BAD_FIELD`` (0x16) added.

10 Faults
=========

10.1 Read errors
----------------

A read response with ``err`` set is handled by its purpose, as listed in
the following table. The command always continues with its next row and
then with the next command.

.. list-table:: Read error outcomes
   :header-rows: 1
   :widths: 30 70

   * - Read
     - Outcome
   * - Descriptor
     - The command retires as ``DESC_READ_ERROR``
   * - Statistics pass
     - The row is suppressed: it is not read in the output pass and writes
       nothing. Its other beats are still read, classified and counted.
   * - Output pass
     - Every output beat that holds an element of the errored beat is
       dropped. The other beats of the row are written, and the row is
       suppressed.
   * - Parameter load
     - Every row of the command is suppressed. The statistics pass runs and
       counts as usual, and the output pass reads and writes nothing. The
       rest of the load is still read.

A suppressed row counts once in the suppressed rows of the status entry,
and a command with any suppressed row retires as ``READ_ERROR``.

10.2 Abort
----------

Abort is as section 10.2 of the matrix engine specification: taken in the
handshake cycle of the ``CTRL`` write, ``ENABLE`` cleared, no new request
presented except reads already queued for a port, responses taken and
discarded, and ``ABORT_DONE`` set once no request is presented, no read is
open and validation is empty, with all per-command state returned to reset.
No read or write is presented from cycle A until ``ENABLE`` is set. The
counts of an aborted command are those gathered before ``ABORT_DONE``, each
at most the count of the complete command. When the scratchpad accepts
every presented request within 8 cycles and answers every read within 32
cycles, ``ABORT_DONE`` is set within 300 cycles of the abort.

10.3 Reset
----------

Reset is as section 2.4 of the matrix engine specification. A command
running at reset is lost and writes no status, and the statistics FIFO, the
parameter buffer and every response FIFO are emptied.

11 Outcomes of coincident requests
==================================

Section 11 of the matrix engine specification applies, with "last write"
read as "last write of the last row, accepted or dropped". A dropped write
has no cycle at the ports. It is made no earlier than the cycle after the
acceptance of the write before it. Where the last row ends in dropped
writes, or is suppressed and writes nothing, an abort taken after the
acceptance of the command's last accepted write can retire the command
either as ``ABORTED`` or with its own code. The further cases of the vector
unit are listed in the following table.

.. list-table:: Coincident requests of the vector unit
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - X overlaps P or the ring
     - Allowed. Each reads the shared beats as its own layout gives them.
   * - In-place command (section 6.5)
     - The output pass writes output beat b of row r only after it has read
       every input beat of row r at or below b, so the result is that of
       the original X.
   * - The two read ports address one beat in the same cycle
     - Allowed, both return the beat
   * - A write and a read of a later row of the same command on one beat
     - Cannot happen: rows do not share beats, as the stride is at least
       the row length

12 Performance
==============

The element rate is ``R x L`` summed over the commands, divided by 16 times
the cycles from the first doorbell write to the acceptance of the last
write. A fully used block reads one beat per cycle on each port and writes
one. The targets are listed in the following table.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Condition
   * - Element rate at least 90%
     - SOFTMAX, BF16 in and out, R = 64, L = 4,096, stall-free scratchpad
   * - Element rate at least 90%
     - SOFTMAX, BF16 in and out, R = 1,024, L = 256, stall-free
   * - Element rate at least 90%
     - LAYERNORM, BF16 in and out, R = 256, L = 4,096, with gamma and beta,
       stall-free
   * - Element rate at least 70%
     - Each of the three with 20% random request stalls on both read ports
   * - Malformed descriptor retired within 16 cycles
     - From reaching the ring head, as in the matrix engine
   * - ``ABORT_DONE`` within 300 cycles
     - Section 10.2

Rows of 4,096 BF16 values take 256 beats, so X of the LAYERNORM target
(R = 256) fills the whole scratchpad and leaves no room for Y. The target
is measured over four back-to-back commands of 64 rows on one X, Y and
parameter rows, counted from the first doorbell to the acceptance of the
last write of the fourth command.

FP32 input halves the rate, since a beat holds 8 elements, and FP32 output
halves it at the write port. E4M3 input is limited to 16 elements a cycle by
the lanes. The rate for R = 4,096 and L = 16 is measured and reported
without a target.
