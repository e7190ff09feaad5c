======================================
Coot-MXE Interface Specification
======================================

1 Design
========

Coot-MXE is a matrix engine with a DIM x DIM output-stationary array and its
own command sequencer. Software writes 32-byte command descriptors into a
64-entry ring in the scratchpad and rings a doorbell over a 32-bit
AXI4-Lite slave. The engine reads each descriptor, validates it, and runs it
as a loop of DIM x DIM output tiles. Operands come from two 256-bit
scratchpad read ports, and results leave through one 256-bit write port with
byte strobes. Every command ends with exactly one status entry in a status
table, an advance of the ring head, and optionally an interrupt.

The engine runs INT8 x INT8, INT8 x INT4 and FP8 E4M3 x E4M3 matrix
multiplication (GEMM) and implicit-GEMM convolution (CONV). Products are
accumulated exactly, so results never depend on tiling or the order of the
reduction. Each output element then passes through a per-channel bias, a
16-bit scale, a rounding right shift, optional clamp bounds and a saturating
conversion to INT8, E4M3, BF16 or FP32.

DIM is 32 in the product configuration and 8 in the layout configuration.
The ports, registers, descriptor and memory layouts are identical for both.
DIM sets the tile size of section 5.3, and with it the order of the writes,
the tiles that a read error suppresses, the NaN and subnormal counts of
section 7.3 and ``CNT_WAVEFRONTS``. It also sets ``CONFIG`` and the
``in_place`` rule of section 6.4. The results of a command that retires
with ``OK`` do not depend on DIM.

2 Ports
=======

2.1 Port list
-------------

The ports of ``cmx_top`` are listed in the following table. The payloads are
packed structs defined in ``cmx_pkg`` and passed as type parameters.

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
     - AXI4-Lite AW, W, AR channels and B, R ready (12-bit address,
       32-bit data)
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
     - Read port A request (descriptors and operand A)
   * - ``rd_a_rsp_valid``, ``rd_a_rsp``
     - in
     - ``cmx_rd_rsp_t``
     - Read port A response (256-bit data, error bit)
   * - ``rd_b_req_valid``, ``rd_b_req_ready``, ``rd_b_req``
     - out, in, out
     - ``cmx_rd_req_t``
     - Read port B request (operand B and parameter table)
   * - ``rd_b_rsp_valid``, ``rd_b_rsp``
     - in
     - ``cmx_rd_rsp_t``
     - Read port B response
   * - ``wr_req_valid``, ``wr_req_ready``, ``wr_req``
     - out, in, out
     - ``cmx_wr_req_t``
     - Write port (16-bit beat address, 32 byte strobes, 256-bit data)

The single parameter of ``cmx_top`` that a user sets is ``Dim`` (8, 16 or
32). The payload types are type parameters whose defaults are the packed
structs of ``cmx_pkg``. A replacement type must have the same fields, with
the same names, widths and order.

The scratchpad payloads hold the fields in the following table.

.. list-table:: Scratchpad port payloads
   :header-rows: 1
   :widths: 18 12 12 58

   * - Struct
     - Field
     - Bits
     - Meaning
   * - ``cmx_rd_req_t``
     - ``addr``
     - 15:0
     - Beat address
   * - ``cmx_rd_rsp_t``
     - ``err``
     - 256
     - Read error. The data is undefined when it is set.
   * - ``cmx_rd_rsp_t``
     - ``data``
     - 255:0
     - Beat data
   * - ``cmx_wr_req_t``
     - ``addr``
     - 303:288
     - Beat address
   * - ``cmx_wr_req_t``
     - ``strb``
     - 287:256
     - Byte strobes, bit y for byte y
   * - ``cmx_wr_req_t``
     - ``data``
     - 255:0
     - Beat data

The AXI4-Lite payloads hold the AXI4-Lite channel signals of the same
names, as listed in the following table. ``cmx_axil_req_t`` is driven by
the master and ``cmx_axil_rsp_t`` by the engine.

.. list-table:: AXI4-Lite payloads
   :header-rows: 1
   :widths: 18 14 12 56

   * - Struct
     - Field
     - Bits
     - Meaning
   * - ``cmx_axil_req_t``
     - ``aw_addr``
     - 70:59
     - Write address
   * - ``cmx_axil_req_t``
     - ``aw_prot``
     - 58:56
     - Write protection type
   * - ``cmx_axil_req_t``
     - ``aw_valid``
     - 55
     - Write address valid
   * - ``cmx_axil_req_t``
     - ``w_data``
     - 54:23
     - Write data
   * - ``cmx_axil_req_t``
     - ``w_strb``
     - 22:19
     - Write strobes
   * - ``cmx_axil_req_t``
     - ``w_valid``
     - 18
     - Write data valid
   * - ``cmx_axil_req_t``
     - ``b_ready``
     - 17
     - Write response ready
   * - ``cmx_axil_req_t``
     - ``ar_addr``
     - 16:5
     - Read address
   * - ``cmx_axil_req_t``
     - ``ar_prot``
     - 4:2
     - Read protection type
   * - ``cmx_axil_req_t``
     - ``ar_valid``
     - 1
     - Read address valid
   * - ``cmx_axil_req_t``
     - ``r_ready``
     - 0
     - Read data ready
   * - ``cmx_axil_rsp_t``
     - ``aw_ready``
     - 40
     - Write address ready
   * - ``cmx_axil_rsp_t``
     - ``w_ready``
     - 39
     - Write data ready
   * - ``cmx_axil_rsp_t``
     - ``b_resp``
     - 38:37
     - Write response
   * - ``cmx_axil_rsp_t``
     - ``b_valid``
     - 36
     - Write response valid
   * - ``cmx_axil_rsp_t``
     - ``ar_ready``
     - 35
     - Read address ready
   * - ``cmx_axil_rsp_t``
     - ``r_data``
     - 34:3
     - Read data
   * - ``cmx_axil_rsp_t``
     - ``r_resp``
     - 2:1
     - Read response
   * - ``cmx_axil_rsp_t``
     - ``r_valid``
     - 0
     - Read data valid

2.2 Scratchpad ports
--------------------

A scratchpad beat is 32 bytes. Every scratchpad address on the ports and in
descriptors is a beat address, 16 bits wide for the 2 MiB scratchpad. Byte y
of beat b is bits ``[8y+7:8y]`` of the data word. Multi-byte values are
little-endian.

A read request is a valid/ready handshake carrying ``addr``. Once valid is
raised it stays high, with the same address, until ready is seen. Responses
return in request order, exactly one per accepted request, no earlier than
the cycle after acceptance, with 256 bits of ``data`` and an ``err`` bit.
Responses have no ready: the engine always has room for them. The engine
never has more than 32 requests open on one port. A response with ``err``
set has undefined data. The engine reads only ring slots (section 3.2) and
the beats listed in section 10.1. Port A carries the descriptor reads and
the A reads, and port B the B and parameter reads. A descriptor read can
fall between any two A reads.

A read is open from the cycle after its acceptance until the cycle of its
response. A response in a cycle in which no read is open on its port is
ignored and changes no state or count. While reads are open, an extra
response cannot be told apart from a real one and is taken as the response
of the oldest open read, so the scratchpad must not send one.

A write request is a valid/ready handshake carrying ``addr``, ``strb`` and
``data``. It stays presented, unchanged, until accepted. A write is complete
when it is accepted. There is no write response. Strobe bit y enables byte y,
and bytes whose strobe is clear must keep their contents. The engine never
presents a write with an all-zero strobe.

The two read ports may address the same beat in the same cycle. Within a
command the engine needs no ordering between its write port and its read
ports. It presents a write only after every read of that beat by the same
command has returned, and it reads no beat that the command has written
(section 6.4). The scratchpad must make a write that it accepts visible to
every read that it accepts in a later cycle, on either port. The engine
relies on this only between commands. A command that reads the results of
an earlier command sees them, because a command retires only after its last
write is accepted and the next command issues its first operand read after
that retirement. Descriptor reads and result writes do not meet, because no
C region may overlap the ring.

2.3 AXI4-Lite slave
-------------------

The slave follows AXI4-Lite with these properties. A write is taken when AW
and W are both valid: ``aw_ready`` and ``w_ready`` rise together for one
cycle, in the cycle after both valids are first seen, and the B response
follows one or more cycles later. A read is taken when ``ar_ready`` rises
for one cycle, in the cycle after ``ar_valid`` is seen while no read
response is pending, and R follows one or more cycles later. The slave holds
at most one write and one read in progress, and takes no new request on a
channel until its response has been accepted. ``w_strb``, ``aw_prot`` and
``ar_prot`` are ignored, and every write writes the whole word. Address bits
``[1:0]`` are ignored, so an unaligned address accesses the word that
contains it.

The responses are listed in the following table.

.. list-table:: AXI4-Lite responses
   :header-rows: 1
   :widths: 46 14 40

   * - Access
     - Response
     - Effect
   * - Read of a register or a status entry
     - ``OKAY``
     - Returns its value
   * - Write of a RW or W1C register
     - ``OKAY``
     - As section 8 gives
   * - Write of a RO register or the status table
     - ``OKAY``
     - None
   * - Read of an address not in the map of section 8
     - ``SLVERR`` (``2'b10``)
     - Returns zero
   * - Write of an address not in the map
     - ``SLVERR``
     - None

The handshake cycle of an access is the cycle in which its ready is high.
A write takes effect at the clock edge that starts its handshake cycle, and
every check that decides whether it is taken (section 9.1) uses the values
of the cycle before. A read returns the value that its register or status
entry holds in the cycle before its handshake cycle. A change made at the
edge that starts the handshake cycle, by hardware or by a write, is
therefore not seen, and a read and a write whose handshakes complete in the
same cycle return the value before the write. ``RING_HEAD`` is read like any
other register: it holds the head set by the last taken head write or
advanced by the retirements since (section 9.2).

2.4 Reset
---------

The engine has one clock domain. ``rst_n`` is asserted asynchronously and
released through a two-stage synchronizer, so the engine leaves reset on the
second rising edge of ``clk`` after ``rst_n`` rises. While reset is asserted
and until it is released internally, ``aw_ready``, ``w_ready`` and
``ar_ready`` are low, no B or R response is valid and no read or write
request is presented. A transfer presented in the first cycle after release
is accepted normally.

Reset returns every control state to idle and every register of section 8 to
its reset value. The contents of the status table are undefined after reset.
A command running at reset is lost and writes no status. Any read or write
request presented at reset is withdrawn.

The scratchpad must not deliver, after a reset, a response to a read
accepted before it. Its port logic is reset with the engine to ensure this.
A read is open on a port from the cycle after its request handshake until
its response. A response that arrives while no read is open on its port is
ignored. The engine cannot tell any other surplus response from the answer
to its oldest open read.

3 Memory layouts
================

3.1 Operands and results
------------------------

Byte addresses below are ``32 x beat + offset``. The layouts are listed in
the following table.

.. list-table:: Memory layouts
   :header-rows: 1
   :widths: 18 82

   * - Array
     - Location of element
   * - A (GEMM)
     - A(m, k) at byte ``32 (a_base + m a_stride) + k``. Row-major M x K,
       every row starting on a beat.
   * - A (CONV)
     - Input pixel (y, x), channel c at byte
       ``32 (a_base + (y W + x) a_stride) + c``. NHWC, one image, each pixel
       starting on a beat with a pixel stride of ``a_stride`` beats.
   * - B (8-bit)
     - B(k, n) at byte ``32 (b_base + k b_stride) + n``.
   * - B (INT4)
     - B(k, n) in the byte ``32 (b_base + k b_stride) + floor(n / 2)``, in
       the low nibble for even n and the high nibble for odd n.
   * - C
     - C(m, n) at byte ``32 (c_base + m c_stride) + n out_bytes``, where
       ``out_bytes`` is 1 for INT8 and E4M3, 2 for BF16 and 4 for FP32.
   * - P
     - Record of output channel n at byte ``32 p_base + 8 n``.

For CONV the rows of B are ordered (kh, kw, c) with c fastest, so that B row
``k = (kh KW + kw) C + c``.

A parameter record holds the fields in the following table.

.. list-table:: Parameter record
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0 to 3
     - ``bias``
     - Signed 32-bit bias, in accumulator LSB units
   * - 4 to 5
     - ``scale``
     - Signed 16-bit scale
   * - 6
     - ``shift``
     - Right shift in bits ``[5:0]``. Bits ``[7:6]`` are ignored.
   * - 7
     - reserved
     - Ignored

3.2 Command ring
----------------

The ring holds 64 descriptors, one per beat, at ``RING_BASE + slot``. The
ring base is 64-beat aligned, so the ring never crosses the end of the
scratchpad.

4 Descriptor
============

4.1 Layout
----------

A descriptor is one beat of eight 32-bit words, word w in bytes 4w to 4w+3.
The fields are listed in the following table. Fields marked GEMM or CONV are
reserved for the other opcode.

.. list-table:: Descriptor fields
   :header-rows: 1
   :widths: 8 12 18 10 52

   * - Word
     - Bits
     - Field
     - Opcode
     - Meaning
   * - 0
     - 3:0
     - ``opcode``
     - both
     - 1 GEMM, 2 CONV
   * - 0
     - 5:4
     - ``in_fmt``
     - both
     - 0 INT8 x INT8, 1 INT8 x INT4 (B is INT4), 2 E4M3 x E4M3
   * - 0
     - 7:6
     - ``out_fmt``
     - both
     - 0 INT8, 1 E4M3, 2 BF16, 3 FP32
   * - 0
     - 8
     - ``nan_policy``
     - both
     - 0 propagate, 1 zero (section 7.3)
   * - 0
     - 9
     - ``in_place``
     - both
     - Permits the one overlap of section 6.4
   * - 0
     - 10
     - ``irq_en``
     - both
     - Set ``CMD_DONE`` at retirement
   * - 0
     - 11
     - ``clamp_lo_en``
     - both
     - Apply ``clamp_lo``
   * - 0
     - 12
     - ``clamp_hi_en``
     - both
     - Apply ``clamp_hi``
   * - 0
     - 27:16
     - ``c_stride``
     - both
     - C row stride in beats
   * - 1
     - 12:0
     - ``m``
     - both
     - GEMM rows of A and C. CONV output pixels.
   * - 1
     - 15:13
     - ``conv_stride``
     - CONV
     - Convolution stride, 1 to 4
   * - 1
     - 28:16
     - ``n``
     - both
     - Columns of B and C (output channels)
   * - 1
     - 31:29
     - ``dilation``
     - CONV
     - Kernel dilation, 1 to 4
   * - 2
     - 16:0
     - ``k``
     - GEMM
     - Reduction length
   * - 2
     - 12:0
     - ``ch``
     - CONV
     - Input channels C
   * - 2
     - 28:16
     - ``ow``
     - CONV
     - Output width in pixels
   * - 3
     - 12:0
     - ``height``
     - CONV
     - Input height H
   * - 3
     - 15:13
     - ``pad_top``
     - CONV
     - Top padding, 0 to 7
   * - 3
     - 28:16
     - ``width``
     - CONV
     - Input width W
   * - 3
     - 31:29
     - ``pad_left``
     - CONV
     - Left padding, 0 to 7
   * - 4
     - 15:0
     - ``a_base``
     - both
     - A beat address
   * - 4
     - 31:16
     - ``b_base``
     - both
     - B beat address
   * - 5
     - 15:0
     - ``c_base``
     - both
     - C beat address
   * - 5
     - 31:16
     - ``p_base``
     - both
     - Parameter table beat address
   * - 6
     - 11:0
     - ``a_stride``
     - both
     - GEMM A row stride. CONV pixel stride. In beats.
   * - 6
     - 14:12
     - ``kh``
     - CONV
     - Kernel height, 1 to 7
   * - 6
     - 27:16
     - ``b_stride``
     - both
     - B row stride in beats
   * - 6
     - 30:28
     - ``kw``
     - CONV
     - Kernel width, 1 to 7
   * - 7
     - 15:0
     - ``clamp_lo``
     - both
     - Signed lower bound
   * - 7
     - 31:16
     - ``clamp_hi``
     - both
     - Signed upper bound

Every bit not assigned to a field of the descriptor's opcode is reserved and
must be zero. The reserved masks are listed in the following table (word 7
first).

.. list-table:: Reserved masks
   :header-rows: 1

   * - Opcode
     - Words 7 to 0
   * - GEMM
     - ``00000000 F000F000 00000000 00000000 FFFFFFFF FFFE0000 E000E000 F000E000``
   * - CONV
     - ``00000000 80008000 00000000 00000000 00000000 E000E000 00000000 F000E000``

5 Command execution
===================

5.1 GEMM
--------

A GEMM computes, for every m < M and n < N,
``C(m, n) = post(acc(m, n), n)`` with
``acc(m, n) = sum over k < K of A(m, k) x B(k, n)``, where ``post`` is the
output stage of section 7. Bytes of C outside the elements m < M, n < N are
never written.

5.2 CONV
--------

A CONV is the GEMM whose A row m is the receptive field of output pixel m.
With ``oh = floor(m / OW)`` and ``ow = m mod OW``, element k of row m (with
``k = (kh KW + kw) C + c``) is the input pixel
``y = oh conv_stride - pad_top + kh dilation``,
``x = ow conv_stride - pad_left + kw dilation``, channel c, and is zero when
y or x lies outside ``[0, H)`` or ``[0, W)``. K is ``KH x KW x C``. Such
zeros are never read from the scratchpad.

5.3 Tile order
--------------

A command runs as a loop over DIM x DIM output tiles, n tiles outer and m
tiles inner. Tile (m0, n0) covers rows m0 to m0 + DIM - 1 and columns n0 to
n0 + DIM - 1, and each tile is computed over its full K.

5.4 Write rules
---------------

Each valid output row of a tile is written as one or more beats. A row of
``DIM x out_bytes`` bytes takes at most ``max(1, DIM x out_bytes / 32)``
beats, and a beat that would hold no valid element is not written. When
a row is shorter than a beat it is placed at byte offset
``(n0 x out_bytes) mod 32`` of its beat, so at DIM below 32 several tiles
write different bytes of one beat. Strobes cover exactly the bytes of
elements m < M and n < N, and each byte of C is written at most once per
command. Every write lies in the C region of section 6.3.

The write port carries every write of a tile before the first write of the
next tile in the loop order of section 5.3, so the writes of two tiles do not
interleave. A suppressed tile (section 10.1) writes nothing. The order of
the rows of a tile, and of the beats of a row, is free. A command retires
only after its last write is accepted, and the next command presents its
first write after that retirement. The writes of two commands therefore
do not interleave either, and where both write a byte, the later command's
value remains.

6 Validation
============

6.1 Order and timing
--------------------

Every descriptor is validated before any operand, parameter or result
access. A descriptor that fails retires at once with the first failing code
in the order of the following table, and with no scratchpad access beyond
its own descriptor read.

.. list-table:: Validation codes in precedence order
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Condition
   * - 0x10
     - ``BAD_OPCODE``
     - ``opcode`` is not 1 or 2
   * - 0x11
     - ``BAD_FORMAT``
     - ``in_fmt`` is 3
   * - 0x12
     - ``BAD_RESERVED``
     - A reserved bit of section 4 is set
   * - 0x13
     - ``BAD_DIM``
     - A dimension of section 6.2 is zero or above its limit
   * - 0x14
     - ``BAD_REGION``
     - A region of section 6.3 ends past the scratchpad, or a stride is
       below its row length
   * - 0x15
     - ``BAD_OVERLAP``
     - The C region overlaps another region (section 6.4)

The slot after the head is read only once the head has a verdict. While the
head descriptor of an idle engine is read and validated, the next slot is
not read. When the head fails validation or its descriptor read returns an
error, the read of the next slot is presented no earlier than the retire
cycle S of the head (section 9.2). A run of malformed descriptors is thus
read and validated one at a time, and section 12 bounds each of them.

6.2 Dimensions
--------------

The limits are listed in the following table. Each field must lie in its
range.

.. list-table:: Dimension limits
   :header-rows: 1

   * - Opcode
     - Field
     - Range
   * - both
     - ``m``, ``n``
     - 1 to 4,096
   * - GEMM
     - ``k``
     - 1 to 65,536
   * - CONV
     - ``height``, ``width``, ``ow``, ``ch``
     - 1 to 4,096
   * - CONV
     - ``kh``, ``kw``
     - 1 to 7
   * - CONV
     - ``conv_stride``, ``dilation``
     - 1 to 4
   * - CONV
     - derived ``K = kh x kw x ch``
     - at most 65,536

``pad_top`` and ``pad_left`` take any value 0 to 7.

6.3 Regions
-----------

A region is the beat interval ``[base, end)`` with
``end = base + (rows - 1) x stride + row_beats``, computed exactly. Its rows
and row lengths are listed in the following table, where ``bits`` is 8 for
8-bit B and 4 for INT4 B.

.. list-table:: Regions
   :header-rows: 1

   * - Region
     - base
     - rows
     - stride
     - row_beats
   * - A (GEMM)
     - ``a_base``
     - M
     - ``a_stride``
     - ``ceil(K / 32)``
   * - A (CONV)
     - ``a_base``
     - H x W
     - ``a_stride``
     - ``ceil(C / 32)``
   * - B
     - ``b_base``
     - K
     - ``b_stride``
     - ``ceil(N x bits / 256)``
   * - C
     - ``c_base``
     - M
     - ``c_stride``
     - ``ceil(N x out_bytes / 32)``
   * - P
     - ``p_base``
     - 1
     - 0
     - ``ceil(N / 4)``

``BAD_REGION`` is reported when any region has ``end`` above 65,536, when
``c_stride`` is below the C row length, or for CONV when ``a_stride`` is
below ``ceil(C / 32)``. A and B strides may be anything else, including zero.

6.4 Overlap
-----------

The ring occupies ``[RING_BASE, RING_BASE + 64)``, with ``RING_BASE`` as
it is when the descriptor is validated. Overlap compares the beat intervals
of section 6.3, whether or not the bytes that the command accesses meet, so
a C region that lies in the gaps between the rows of A still overlaps A.
Intervals that only touch do not overlap. The outcomes are listed in the
following table.

.. list-table:: Overlap outcomes
   :header-rows: 1
   :widths: 40 60

   * - Regions that intersect
     - Outcome
   * - C and B, C and P, C and the ring
     - ``BAD_OVERLAP``
   * - C and A
     - ``BAD_OVERLAP``, except in the in-place case below
   * - Any two of A, B, P and the ring
     - Allowed. Each operand reads the shared beats as its own layout
       gives them.

The one permitted overlap of C with A needs all of these: the opcode is
GEMM, ``in_place`` is set, N is at most DIM, ``c_base`` equals ``a_base``
and ``c_stride`` equals ``a_stride``. Every tile then writes only rows of A
that no later tile reads, so the result equals the result from the original
A. The ``in_place`` bit has no other effect.

An operand region may cover ring slots. The engine reads the bytes stored
there at the time of each read, so such a command has a defined result only
while software leaves those slots unchanged until it retires.

7 Numerics
==========

7.1 Inputs and products
-----------------------

INT8 elements are signed 8-bit. INT4 elements are signed 4-bit. E4M3
elements have a sign, a 4-bit exponent e with bias 7 and a 3-bit mantissa
f: the value is ``(-1)^s 2^(e-7) (1 + f/8)`` for e > 0 and
``(-1)^s 2^-6 (f/8)`` for e = 0. ``S.1111.111`` (0x7F and 0xFF) is NaN. There
are no infinities.

The accumulator is an exact signed integer. For integer inputs its LSB is 1.
For E4M3 inputs its LSB is 2^-18, so every E4M3 product is an exact integer
multiple of the LSB. The accumulator has 54 bits and never overflows.

7.2 Output stage
----------------

Each output element goes through the steps in the following table, in order,
with the record of its output channel n. All steps are exact except where
the table says round.

.. list-table:: Output stage
   :header-rows: 1
   :widths: 14 43 43

   * - Step
     - INT8 output
     - E4M3, BF16, FP32 output
   * - Bias
     - ``S = acc + bias``
     - same
   * - Scale
     - ``P = S x scale``
     - same
   * - Shift
     - ``R = P / 2^shift``, rounded to the nearest integer, ties to even
     - ``V = P / 2^shift``, exact
   * - Clamp
     - ``R = max(R, clamp_lo)`` if ``clamp_lo_en``, then
       ``R = min(R, clamp_hi)`` if ``clamp_hi_en``
     - the same bounds applied to V
   * - Convert
     - saturate to [-128, 127]
     - ``x = V x LSB`` rounded once to the nearest value of the format,
       ties to even, with unbounded exponent, then limited to the largest
       finite magnitude
   * - NaN
     - output 0
     - output the quiet NaN of the format

Every step before the conversion works in accumulator LSB units, so for
E4M3 inputs the bias, the clamp bounds and an INT8 result count units of
2^-18. For float outputs, LSB is 2^-18 for E4M3 inputs and 1 otherwise. Subnormal
results of the output format are produced at their own precision. A result
that rounds to zero keeps the sign of x, and an exact zero is +0. The largest
finite values are 448 for E4M3, ``0x7F7F`` for BF16 and ``0x7F7FFFFF`` for
FP32. The quiet NaNs are 0x7F, 0x7FC0 and 0x7FC00000. Overflow of the
integer steps is found from guard bits, following Nord, *Cosine Modulated
Filter Banks*, section 3.2.3: all bits above the target width must
equal the sign bit.

A saturation is counted for each element of the command's valid rows and
columns, outside suppressed tiles, whose converted value was limited: an INT8 result outside
[-128, 127], or a float result whose rounded magnitude exceeds the largest
finite value. A NaN output is never counted as a saturation.

7.3 NaN handling and the input screen
-------------------------------------

With E4M3 inputs, every element read from A or B is screened as it enters.
Under the propagate policy a NaN operand makes every accumulator it
contributes to NaN. Under the zero policy a NaN operand is replaced by +0
and the command's ``NAN_ZEROED`` flag is set. The screen does nothing for
integer inputs.

The screen counts the NaN and subnormal elements of the A and B matrices of
section 5 (for CONV, of the implicit A). An element is subnormal when its
exponent field is zero and its mantissa is not. An element is counted each time it
is read: an A element once per n tile, a B element once per m tile.
Elements outside the valid rows, columns and reduction length, padding, and
data of a beat with a read error count as zeros. The beats of a suppressed
tile that return without an error are screened as usual. They add to the
counts and can set ``NAN_ZEROED``, so a read error changes the counts only
by the elements of its own beat.

8 Registers
===========

8.1 Map
-------

The registers are listed in the following table. Offsets are in bytes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 18 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x434D5801
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - see 8.2
     - Build configuration
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``ENABLE`` (bit 0), ``ABORT`` (bit 1, write-only, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x4
     - ``BUSY`` (bit 0), ``ABORTING`` (bit 1), ``IDLE`` (bit 2)
   * - 0x010
     - ``RING_BASE``
     - RW
     - 0
     - Ring beat address, bits ``[15:6]``. Bits ``[5:0]`` read as zero.
   * - 0x014
     - ``RING_HEAD``
     - RW
     - 0
     - Consumer index, bits ``[6:0]``
   * - 0x018
     - ``RING_TAIL``
     - RW
     - 0
     - Producer index, bits ``[6:0]``
   * - 0x020
     - ``INT_STATUS``
     - W1C
     - 0
     - ``CMD_DONE`` (0), ``CMD_ERROR`` (1), ``ABORT_DONE`` (2),
       ``DOORBELL_ERROR`` (3)
   * - 0x024
     - ``INT_ENABLE``
     - RW
     - 0
     - Enable per cause, bits ``[3:0]``
   * - 0x040
     - ``CNT_COMMANDS``
     - RO
     - 0
     - Retired commands
   * - 0x044
     - ``CNT_ERRORS``
     - RO
     - 0
     - Retired commands whose code is not ``OK``
   * - 0x048
     - ``CNT_NANS``
     - RO
     - 0
     - Sum of the per-command NaN counts
   * - 0x04C
     - ``CNT_SUBNORMALS``
     - RO
     - 0
     - Sum of the per-command subnormal counts
   * - 0x050
     - ``CNT_SATURATIONS``
     - RO
     - 0
     - Sum of the per-command saturation counts
   * - 0x054
     - ``CNT_SUPPRESSED``
     - RO
     - 0
     - Sum of the suppressed tiles
   * - 0x058
     - ``CNT_BUSY_CYCLES``
     - RO
     - 0
     - Cycles with ``STATUS.BUSY`` set
   * - 0x05C
     - ``CNT_WAVEFRONTS``
     - RO
     - 0
     - Wavefronts launched into the array, one per k step of each tile,
       suppressed tiles included
   * - 0x800 to 0xBFF
     - status table
     - RO
     - undefined
     - 64 entries of four words (section 9.2)

Unlisted bits read as zero and ignore writes. A ``RING_HEAD`` or
``RING_TAIL`` write takes bits ``[6:0]`` as the new index, and its checks
(section 9.1) look at these bits only. Bits ``[31:7]`` of such a write are
ignored and never cause ``DOORBELL_ERROR``.

Every counter is 32 bits and saturates at 0xFFFFFFFF instead of wrapping.
``CNT_COMMANDS``, ``CNT_ERRORS`` and the four sums change in the retire
cycle S of each command (section 9.2), together with ``RING_HEAD`` and
``INT_STATUS``. ``CNT_BUSY_CYCLES`` and ``CNT_WAVEFRONTS`` include a cycle,
or a wavefront launched in it, from the next cycle on. Only reset clears
the counters. A command retired as ``ABORTED`` is counted like any other
(section 10.2), and an abort that retires no command changes no counter.

8.2 CONFIG
----------

``CONFIG`` holds DIM in bits ``[7:0]``, the ring size (64) in bits
``[15:8]``, the open-read limit per port (32) in bits ``[23:16]`` and the
accumulator width (54) in bits ``[31:24]``.

8.3 STATUS
----------

``BUSY`` is set from the cycle after a command is accepted (section 9.1)
to the cycle before its retire cycle S, and stays set when the next command
is accepted at that retirement. ``ABORTING`` is set from the handshake cycle
of the abort write to the cycle before ``INT_STATUS`` shows ``ABORT_DONE``.
``IDLE`` is set when ``BUSY`` and ``ABORTING`` are clear and no descriptor
read or validation is in progress.

9 Command flow
==============

9.1 Ring, doorbells and acceptance
----------------------------------

``RING_HEAD`` and ``RING_TAIL`` are 7-bit indices whose low six bits are the
slot and whose bit 6 is a wrap bit. The ring holds
``(RING_TAIL - RING_HEAD) mod 128`` commands, at most 64. ``RING_HEAD`` is
the slot of the oldest command not yet retired. The writes that software can
make are listed in the following table, with their effect. A write of this
table that is ignored sets ``DOORBELL_ERROR``, and no other write sets it.

.. list-table:: Doorbell and ring writes
   :header-rows: 1
   :widths: 18 42 40

   * - Register
     - Taken when
     - Otherwise
   * - ``RING_TAIL``
     - ``(new - head) mod 128`` is at least ``(tail - head) mod 128`` and at
       most 64
     - ignored (overflow or backwards move)
   * - ``RING_HEAD``
     - ``ENABLE`` is clear, ``STATUS.IDLE`` is set, and
       ``(new - head) mod 128`` is at most ``(tail - head) mod 128``
     - ignored
   * - ``RING_BASE``
     - ``ENABLE`` is clear and ``STATUS.IDLE`` is set
     - ignored

The checks use the register values of the cycle before the handshake cycle
of the write (section 2.3). Software moves an empty ring to another slot by
writing the tail and then the head.

When ``ENABLE`` is set, the ring is not empty and the engine is idle, the
engine reads the head descriptor on port A. A command on an idle engine is
accepted, and will retire exactly once, in the handshake cycle h of the
doorbell or ``ENABLE`` write that starts it. ``STATUS.BUSY`` is set from
cycle h + 1, and the descriptor read is presented on the port in cycle
h + 2. While a command runs, the engine reads and validates the next slot
(head + 1) as soon as the tail covers it. That prefetched descriptor is
accepted in the cycle before the retire cycle S of the running command, if
``ENABLE`` is set in that cycle. It is discarded, including a read or a
validation still in progress, on abort, on a ``RING_HEAD`` write, on reset
and when the running command retires with ``ENABLE`` clear. After a discard
the head slot is read again once ``ENABLE`` is set. Commands never overlap
in the data path.

Software may write a slot outside ``[RING_HEAD, RING_TAIL)`` at any time.
It may change a slot from head to tail, or ``RING_BASE``, only while
``ENABLE`` is clear and ``STATUS.IDLE`` is set, because the engine reads a
slot as soon as it is the head, or the slot after a running head, and the
tail covers it. A slot in that range that is rewritten while ``ENABLE`` is
set runs the descriptor returned by the engine's last read of it before its
acceptance, which may be the old or the new one. A slot two or more places
past the head has not been read.

9.2 Retirement and the status table
-----------------------------------

A command retires after its last write is accepted, or at once for a
validation failure or a descriptor read error. At retirement the engine
writes the status entry at the command's slot, then advances ``RING_HEAD``
by one, adds the command's counts to the counters and sets the interrupt
causes. The retire cycle S is the first cycle in which ``RING_HEAD``,
``INT_STATUS``, ``irq`` and the counters show the retirement. The entry
holds its new value from cycle S - 1, so software that reads the new head
and then the entry sees the new entry. The entry is listed in the following
table.

.. list-table:: Status entry (offset 0x800 + 16 x slot)
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - Status code (section 9.3)
   * - 0
     - 15:8
     - Flags: ``NAN_ZEROED`` (8), ``NAN_OUT`` (9), ``SATURATED`` (10),
       ``SUPPRESSED`` (11)
   * - 0
     - 31:16
     - Suppressed tiles, saturating at 0xFFFF
   * - 1
     - 31:0
     - NaN count, saturating
   * - 2
     - 31:0
     - Subnormal count, saturating
   * - 3
     - 31:0
     - Saturation count, saturating

``NAN_OUT`` is set when a NaN reached a valid output element of a tile
that was not suppressed, whatever the output format.
``SATURATED`` and ``SUPPRESSED`` are set when their counts are not zero. A
command that fails validation, has a descriptor read error or is aborted
before its descriptor passed validation reports zero counts and flags.

``CMD_DONE`` is set when a command retires with ``irq_en`` set. The bit is
taken as clear for ``DESC_READ_ERROR`` and for a command aborted before its
descriptor passed validation, because the descriptor may not have been
read. ``CMD_ERROR`` is set when a command retires
with a code other than ``OK``.

9.3 Status codes
----------------

The status codes are listed in the following table. The validation codes
are those of section 6.1.

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``OK``
     - Completed, every tile written
   * - 0x01
     - ``READ_ERROR``
     - Completed with some tiles suppressed (count in the entry)
   * - 0x02
     - ``DESC_READ_ERROR``
     - The descriptor read returned an error
   * - 0x03
     - ``ABORTED``
     - Aborted after acceptance
   * - 0x10 to 0x15
     - validation
     - Section 6.1

10 Faults
=========

10.1 Read errors
----------------

A read response with ``err`` set is handled by its purpose. A descriptor
read error retires the command as ``DESC_READ_ERROR``. An operand response
with an error has its data replaced by zeros and poisons the tile that
issued the read. A parameter response with an error poisons every tile of
its n column. A poisoned tile writes nothing and counts one suppressed tile.
It adds no saturations (section 7.2), and its error-free beats are screened
as usual (section 7.3). The command continues with the next tile and
retires as ``READ_ERROR``. The engine then continues with the next command.

The beats that a tile reads, and so the errors that poison it, are listed
in the following table. An element that is not read (a row past M, a column
past N, CONV padding) has no beat.

.. list-table:: Beats read by tile (m0, n0)
   :header-rows: 1
   :widths: 20 80

   * - Operand
     - Beats
   * - A (GEMM)
     - ``a_base + m a_stride + c`` for every row m of the tile below M and
       every chunk ``c < ceil(K / 32)``
   * - A (CONV)
     - ``a_base + (y W + x) a_stride + g`` for every row of the tile below M,
       every (kh, kw) whose input pixel (y, x) lies in the image, and every
       channel group ``g < ceil(C / 32)``
   * - B
     - ``b_base + k b_stride + floor(n0 / 32)`` for every ``k < K``
       (``floor(n0 / 64)`` for INT4 B)
   * - P
     - ``p_base + n0 / 4 + i`` for ``i < ceil(cols / 4)``, where
       ``cols = min(DIM, N - n0)``, read once for the first tile of each n
       column and used by every tile of it

On each port the reads of a tile follow every read of the tile before it in
the loop order of section 5.3. The order of the reads within a tile is free.
An operand error poisons only the tile whose read returned it. A beat that
returns an error on every read, as a failed SRAM row does, poisons every
tile that reads it. An A beat is read once per n tile, and at DIM below 32
one B beat holds several n tiles, so such a beat poisons several tiles.

10.2 Abort
----------

A ``CTRL`` write with ``ABORT`` set takes the abort in its handshake cycle,
whatever the state. From that cycle ``ENABLE`` is clear, whatever bit 0 of
the write says, ``STATUS.ABORTING`` is set and no command is accepted. The
engine presents no new read or write request from that cycle, except reads
that it had already queued for a port before the abort (at most two per
port, a presented one included), which are still presented. A request
already presented stays presented until it is accepted. Responses are taken
and discarded. When no request is presented, no read is open on either port
and validation is empty, all per-command state returns to its reset state,
the running command (if one was accepted) retires as ``ABORTED``, and
``ABORT_DONE`` is set. A is the first cycle in which ``INT_STATUS`` shows
``ABORT_DONE``, and it is the retire cycle S of the aborted command, if
there is one. Section 11 gives the outcome of an abort taken while a command
completes.

The aborted command writes its entry and is counted in ``CNT_COMMANDS`` and
``CNT_ERRORS`` like any other retirement, and it sets ``CMD_ERROR``. If its
descriptor had passed validation, the entry holds the counts and flags
gathered before ``ABORT_DONE``, which are added to the counters, and
``CMD_DONE`` is set when ``irq_en`` is set. Each such count is at most the
count that the complete command would report. Otherwise the entry holds zero
counts and flags and ``CMD_DONE`` stays clear. An abort with no command
accepted writes no status, changes no counter and sets only ``ABORT_DONE``.

A write of ``ENABLE = 1`` whose handshake completes from the abort to cycle
A is ignored, including the write that sets ``ABORT``. Software sets
``ENABLE`` again with a write whose handshake completes in cycle A + 1 or
later. No read or write is presented from cycle A until ``ENABLE`` is set. A
second ``ABORT`` while ``ABORTING`` is set has no effect. Commands left in
the ring stay there, and the head points at the first of them.

When the scratchpad accepts every presented request within 8 cycles and
answers every read within 32 cycles, ``ABORT_DONE`` is set within 300
cycles of the abort.

11 Outcomes of coincident requests
==================================

The outcomes where two requests meet on one register, resource or cycle are
listed in the following table. Cycles are handshake cycles (section 2.3),
S is the retire cycle of section 9.2 and A the cycle of section 10.2 in
which ``INT_STATUS`` first shows ``ABORT_DONE``.

.. list-table:: Coincident requests
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Hardware sets an ``INT_STATUS`` bit in the cycle software clears it
     - The bit is set
   * - ``ABORT`` and ``ENABLE`` set in one write
     - Abort taken, ``ENABLE`` clear
   * - Abort in or before the cycle in which the command's last write is
       accepted
     - The command retires as ``ABORTED``, although its results may be
       complete
   * - Abort after that cycle and before cycle S
     - The command keeps its own status. The prefetched descriptor is not
       accepted and the abort writes no status. Where the command's last
       tiles are suppressed (section 10.1), it retires either as ``ABORTED``
       or with its own code.
   * - Abort of a command that writes nothing (it fails validation, has a
       descriptor read error or has every tile suppressed)
     - Taken in or before the cycle of its descriptor response, the command
       retires as ``ABORTED``. Taken after that cycle and before cycle S, it
       retires either as ``ABORTED`` or with its own code.
   * - Abort in cycle S or later
     - The prefetched descriptor was accepted in cycle S - 1 and retires as
       ``ABORTED``
   * - ``CTRL`` write clearing ``ENABLE`` before cycle S of a retiring
       command
     - The prefetched descriptor is discarded
   * - The same write in cycle S or later
     - The prefetched descriptor was already accepted and runs
   * - ``ENABLE = 1`` write in cycle A
     - Ignored. The first write taken is one in cycle A + 1.
   * - ``RING_TAIL`` write in cycle S of a retiring command
     - The check uses the head before the retirement, and both take effect
   * - Read of ``RING_HEAD``, ``INT_STATUS`` or a counter in cycle S
     - Returns the value before the retirement. A read in cycle S + 1
       returns the new value.
   * - Read of the retiring command's status entry in cycle S - 1
     - Returns the old entry. A read in cycle S returns the new entry.
   * - Register read and write in the same cycle
     - The read returns the value before the write
   * - Software rewrites a ring slot while ``ENABLE`` is set
     - The command runs what the engine last read from the slot (section
       9.1)
   * - Read response while no read is open on its port
     - Ignored (section 2.4)
   * - Result write to a beat that an operand read also addresses
     - Only in the ``in_place`` case of section 6.4, where the result is
       defined. Validation rejects every other case.

12 Performance
==============

MAC utilization is the number of multiply-accumulates a command needs,
``M x N x K``, summed over the commands, divided by ``DIM^2`` times the
cycles from the first doorbell write to the acceptance of the last write.
Each read port delivers at most one beat per cycle, and a fully used array
needs one beat per cycle on each port. The targets are listed in the
following table.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Condition
   * - MAC utilization at least 90%
     - Back-to-back INT8 GEMMs, M = N = 256, K = 1,024, INT8 output, DIM 32,
       stall-free scratchpad
   * - MAC utilization at least 70%
     - The same with 20% random request stalls on both read ports
   * - Malformed descriptor retired within 16 cycles
     - From cycle T, at which it reaches the ring head, to its retire
       cycle S
   * - ``ABORT_DONE`` within 300 cycles
     - Section 10.2

A descriptor reaches the ring head in cycle T. On a cold start T is the
handshake cycle of the doorbell or ``ENABLE`` write that starts an idle
engine (section 9.1). On a warm start T is the retire cycle S of the
command before it. A descriptor that fails validation has its retire cycle
no later than T + 16. The bound holds whatever the ports do on a warm start
whose validation ended before cycle T, as it does for a descriptor
prefetched behind a command that ran long enough. Otherwise it holds when
every descriptor read is accepted in the cycle it is presented and answered
no later than the fourth cycle after its acceptance.
