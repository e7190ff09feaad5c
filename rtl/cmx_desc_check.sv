// ============================================================================
// cmx_desc_check.sv : pipelined command descriptor validation
// ============================================================================
module cmx_desc_check
  import cmx_pkg::*;
#(
    parameter cmx_cfg_t Cfg = CmxCfgDefault
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  cmx_desc_t        in_desc,
    input  logic      [15:0] ring_base,
    output logic             out_valid,
    output logic      [ 7:0] out_code,
    output logic             busy
);

  localparam int unsigned Stages = 5;
  localparam int unsigned EndWidth = 40;
  localparam int unsigned EndBaseWidth = 19;
  localparam int unsigned SpanWidth = $clog2(Cfg.spad_beats) + 1;
  localparam int unsigned ARowsWidth = 2 * DimFieldWidth;
  localparam int unsigned BRowsWidth = KFieldWidth + 2;
  localparam int unsigned LowWidth = 13;
  localparam int unsigned ProdWidth = LowWidth + StrideWidth;
  localparam int unsigned ARowWidth = 13;
  localparam int unsigned BRowWidth = 9;
  localparam int unsigned CRowWidth = 11;
  localparam int unsigned PRowWidth = 12;
  localparam int unsigned KernelWidth = 2 * SmallFieldWidth;
  localparam int unsigned RingSpan = 64;

  localparam logic [EndWidth-1:0] SpadEnd = EndWidth'(Cfg.spad_beats);

  function automatic logic in_range(input logic [KFieldWidth-1:0] value,
                                    input logic [KFieldWidth-1:0] limit);
    return (value != '0) && (value <= limit);
  endfunction

  // Rounds up to whole beats of 2^shift units.
  function automatic logic [KFieldWidth-1:0] ceil_shift(input logic [KFieldWidth+1:0] value,
                                                        input int unsigned shift);
    logic [KFieldWidth+1:0] sum;
    sum = value + ((KFieldWidth + 2)'(1) << shift) - 1'b1;
    return KFieldWidth'(sum >> shift);
  endfunction

  function automatic logic [EndWidth-1:0] widen(input logic signed [EndBaseWidth-1:0] value);
    return {{(EndWidth - EndBaseWidth) {value[EndBaseWidth-1]}}, value};
  endfunction

  logic        [         Stages:1] stage_valid;

  // ==========================================================================
  // Stage 1: field checks and row lengths
  // ==========================================================================
  logic                            is_gemm;
  logic                            is_conv;
  logic        [              1:0] out_shift;
  logic        [     DescBits-1:0] rsvd_mask;
  logic                            gemm_dims_ok;
  logic                            conv_dims_ok;
  logic        [    ARowWidth-1:0] a_row_full;
  logic        [    BRowWidth-1:0] b_row_full;
  logic        [    CRowWidth-1:0] c_row_full;
  logic        [    PRowWidth-1:0] p_row_full;
  logic        [    ARowWidth-1:0] pixel_beats;
  logic        [    ARowWidth-1:0] k_beats;
  int unsigned                     b_shift;
  logic                            dims_ok;
  logic                            bad_stride;
  logic                            in_place_ok;

  logic                            bad_opcode_1;
  logic                            bad_format_1;
  logic                            bad_reserved_1;
  logic                            bad_dim_1;
  logic                            bad_stride_1;
  logic                            is_conv_1;
  logic                            in_place_ok_1;
  logic        [DimFieldWidth-1:0] m_1;
  logic        [  KFieldWidth-1:0] k_1;
  logic        [DimFieldWidth-1:0] height_1;
  logic        [DimFieldWidth-1:0] width_1;
  logic        [DimFieldWidth-1:0] ch_1;
  logic        [  KernelWidth-1:0] kernel_1;
  logic        [    AddrWidth-1:0] a_base_1;
  logic        [    AddrWidth-1:0] b_base_1;
  logic        [    AddrWidth-1:0] c_base_1;
  logic        [    AddrWidth-1:0] p_base_1;
  logic        [  StrideWidth-1:0] a_stride_1;
  logic        [  StrideWidth-1:0] b_stride_1;
  logic        [  StrideWidth-1:0] c_stride_1;
  logic        [    ARowWidth-1:0] a_row_1;
  logic        [    BRowWidth-1:0] b_row_1;
  logic        [    CRowWidth-1:0] c_row_1;
  logic        [    PRowWidth-1:0] p_row_1;

  assign is_gemm   = (in_desc.opcode == OP_GEMM);
  assign is_conv   = (in_desc.opcode == OP_CONV);
  assign rsvd_mask = is_conv ? RsvdMaskConv : RsvdMaskGemm;

  always_comb begin
    unique case (in_desc.out_fmt)
      OUT_BF16: out_shift = 2'd1;
      OUT_FP32: out_shift = 2'd2;
      default:  out_shift = 2'd0;
    endcase
  end

  // Dimension limits
  assign gemm_dims_ok = in_range(KFieldWidth'(in_desc.w2.gemm.k), KFieldWidth'(MaxK));
  always_comb begin
    conv_dims_ok = in_range(KFieldWidth'(in_desc.height), KFieldWidth'(MaxConvImage));
    conv_dims_ok &= in_range(KFieldWidth'(in_desc.width), KFieldWidth'(MaxConvImage));
    conv_dims_ok &= in_range(KFieldWidth'(in_desc.w2.conv.ow), KFieldWidth'(MaxConvImage));
    conv_dims_ok &= in_range(KFieldWidth'(in_desc.w2.conv.ch), KFieldWidth'(MaxConvImage));
    conv_dims_ok &= in_range(KFieldWidth'(in_desc.kh), KFieldWidth'(MaxKernel));
    conv_dims_ok &= in_range(KFieldWidth'(in_desc.kw), KFieldWidth'(MaxKernel));
    conv_dims_ok &= in_range(KFieldWidth'(in_desc.conv_stride), KFieldWidth'(MaxConvStride));
    conv_dims_ok &= in_range(KFieldWidth'(in_desc.dilation), KFieldWidth'(MaxDilation));
  end

  // Row lengths in beats
  assign pixel_beats = ARowWidth'(ceil_shift((KFieldWidth + 2)'(in_desc.w2.conv.ch), 5));
  assign k_beats = ARowWidth'(ceil_shift((KFieldWidth + 2)'(in_desc.w2.gemm.k), 5));
  assign a_row_full = is_conv ? pixel_beats : k_beats;
  assign b_shift = (in_desc.in_fmt == IN_I8_I4) ? 6 : 5;
  assign b_row_full = BRowWidth'(ceil_shift((KFieldWidth + 2)'(in_desc.n), b_shift));
  assign c_row_full = CRowWidth'(ceil_shift((KFieldWidth + 2)'(in_desc.n) << out_shift, 5));
  assign p_row_full = PRowWidth'(ceil_shift((KFieldWidth + 2)'(in_desc.n), 2));

  // Verdict flags
  always_comb begin
    dims_ok = is_conv ? conv_dims_ok : gemm_dims_ok;
    dims_ok &= in_range(KFieldWidth'(in_desc.m), KFieldWidth'(MaxMN));
    dims_ok &= in_range(KFieldWidth'(in_desc.n), KFieldWidth'(MaxMN));
  end

  assign bad_stride = (in_desc.c_stride < StrideWidth'(c_row_full)) ||
      (is_conv && (ARowWidth'(in_desc.a_stride) < pixel_beats));
  assign in_place_ok = is_gemm && in_desc.in_place &&
      (KFieldWidth'(in_desc.n) <= KFieldWidth'(Cfg.dim)) &&
      (in_desc.c_base == in_desc.a_base) && (in_desc.c_stride == in_desc.a_stride);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      bad_opcode_1   <= !is_gemm && !is_conv;
      bad_format_1   <= (in_desc.in_fmt == 2'd3);
      bad_reserved_1 <= |(in_desc & rsvd_mask);
      bad_dim_1      <= !dims_ok;
      bad_stride_1   <= bad_stride;
      is_conv_1      <= is_conv;
      in_place_ok_1  <= in_place_ok;
      m_1            <= in_desc.m;
      k_1            <= in_desc.w2.gemm.k;
      height_1       <= in_desc.height;
      width_1        <= in_desc.width;
      ch_1           <= in_desc.w2.conv.ch;
      kernel_1       <= KernelWidth'(in_desc.kh) * KernelWidth'(in_desc.kw);
      a_base_1       <= in_desc.a_base;
      b_base_1       <= in_desc.b_base;
      c_base_1       <= in_desc.c_base;
      p_base_1       <= in_desc.p_base;
      a_stride_1     <= in_desc.a_stride;
      b_stride_1     <= in_desc.b_stride;
      c_stride_1     <= in_desc.c_stride;
      a_row_1        <= a_row_full;
      b_row_1        <= b_row_full;
      c_row_1        <= c_row_full;
      p_row_1        <= p_row_full;
    end
  end

  // ==========================================================================
  // Stage 2: row counts, C product, region offsets
  // ==========================================================================
  // Each region end is formed as base + row_beats - stride + rows x stride,
  // which avoids a decrement in front of the multiplies.
  logic        [  BRowsWidth-1:0] conv_k;

  logic                           bad_opcode_2;
  logic                           bad_format_2;
  logic                           bad_reserved_2;
  logic                           bad_dim_2;
  logic                           bad_stride_2;
  logic                           in_place_ok_2;
  logic        [  ARowsWidth-1:0] a_rows_2;
  logic        [  BRowsWidth-1:0] b_rows_2;
  logic        [   ProdWidth-1:0] c_prod_2;
  logic signed [EndBaseWidth-1:0] a_end_base_2;
  logic signed [EndBaseWidth-1:0] b_end_base_2;
  logic signed [EndBaseWidth-1:0] c_end_base_2;
  logic        [   SpanWidth-1:0] p_end_2;
  logic        [   AddrWidth-1:0] a_base_2;
  logic        [   AddrWidth-1:0] b_base_2;
  logic        [   AddrWidth-1:0] c_base_2;
  logic        [   AddrWidth-1:0] p_base_2;
  logic        [ StrideWidth-1:0] a_stride_2;
  logic        [ StrideWidth-1:0] b_stride_2;

  assign conv_k = BRowsWidth'(kernel_1) * BRowsWidth'(ch_1);

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      bad_opcode_2 <= bad_opcode_1;
      bad_format_2 <= bad_format_1;
      bad_reserved_2 <= bad_reserved_1;
      bad_dim_2 <= bad_dim_1 || (is_conv_1 && (conv_k > BRowsWidth'(MaxK)));
      bad_stride_2 <= bad_stride_1;
      in_place_ok_2 <= in_place_ok_1;
      a_rows_2 <= is_conv_1 ? ARowsWidth'(height_1) * ARowsWidth'(width_1) : ARowsWidth'(m_1);
      b_rows_2 <= is_conv_1 ? conv_k : BRowsWidth'(k_1);
      c_prod_2 <= ProdWidth'(m_1) * ProdWidth'(c_stride_1);
      a_end_base_2 <= EndBaseWidth'(a_base_1) + EndBaseWidth'(a_row_1) - EndBaseWidth'(a_stride_1);
      b_end_base_2 <= EndBaseWidth'(b_base_1) + EndBaseWidth'(b_row_1) - EndBaseWidth'(b_stride_1);
      c_end_base_2 <= EndBaseWidth'(c_base_1) + EndBaseWidth'(c_row_1) - EndBaseWidth'(c_stride_1);
      p_end_2 <= SpanWidth'(p_base_1) + SpanWidth'(p_row_1);
      a_base_2 <= a_base_1;
      b_base_2 <= b_base_1;
      c_base_2 <= c_base_1;
      p_base_2 <= p_base_1;
      a_stride_2 <= a_stride_1;
      b_stride_2 <= b_stride_1;
    end
  end

  // ==========================================================================
  // Stage 3: A and B partial products, C end
  // ==========================================================================
  logic                           bad_opcode_3;
  logic                           bad_format_3;
  logic                           bad_reserved_3;
  logic                           bad_dim_3;
  logic                           bad_stride_3;
  logic                           in_place_ok_3;
  logic        [   ProdWidth-1:0] a_low_3;
  logic        [   ProdWidth-1:0] a_high_3;
  logic        [   ProdWidth-1:0] b_low_3;
  logic        [   ProdWidth-1:0] b_high_3;
  logic        [    EndWidth-1:0] c_end_3;
  logic signed [EndBaseWidth-1:0] a_end_base_3;
  logic signed [EndBaseWidth-1:0] b_end_base_3;
  logic        [   SpanWidth-1:0] p_end_3;
  logic        [   AddrWidth-1:0] a_base_3;
  logic        [   AddrWidth-1:0] b_base_3;
  logic        [   AddrWidth-1:0] c_base_3;
  logic        [   AddrWidth-1:0] p_base_3;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      bad_opcode_3   <= bad_opcode_2;
      bad_format_3   <= bad_format_2;
      bad_reserved_3 <= bad_reserved_2;
      bad_dim_3      <= bad_dim_2;
      bad_stride_3   <= bad_stride_2;
      in_place_ok_3  <= in_place_ok_2;
      a_low_3        <= ProdWidth'(a_rows_2[LowWidth-1:0]) * ProdWidth'(a_stride_2);
      a_high_3       <= ProdWidth'(a_rows_2[ARowsWidth-1:LowWidth]) * ProdWidth'(a_stride_2);
      b_low_3        <= ProdWidth'(b_rows_2[LowWidth-1:0]) * ProdWidth'(b_stride_2);
      b_high_3       <= ProdWidth'(b_rows_2[BRowsWidth-1:LowWidth]) * ProdWidth'(b_stride_2);
      c_end_3        <= widen(c_end_base_2) + EndWidth'(c_prod_2);
      a_end_base_3   <= a_end_base_2;
      b_end_base_3   <= b_end_base_2;
      p_end_3        <= p_end_2;
      a_base_3       <= a_base_2;
      b_base_3       <= b_base_2;
      c_base_3       <= c_base_2;
      p_base_3       <= p_base_2;
    end
  end

  // ==========================================================================
  // Stage 4: A and B ends
  // ==========================================================================
  logic                 bad_opcode_4;
  logic                 bad_format_4;
  logic                 bad_reserved_4;
  logic                 bad_dim_4;
  logic                 bad_stride_4;
  logic                 bad_c_end_4;
  logic                 in_place_ok_4;
  logic [ EndWidth-1:0] a_end_4;
  logic [ EndWidth-1:0] b_end_4;
  logic [SpanWidth-1:0] c_end_4;
  logic [SpanWidth-1:0] p_end_4;
  logic [AddrWidth-1:0] a_base_4;
  logic [AddrWidth-1:0] b_base_4;
  logic [AddrWidth-1:0] c_base_4;
  logic [AddrWidth-1:0] p_base_4;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      bad_opcode_4 <= bad_opcode_3;
      bad_format_4 <= bad_format_3;
      bad_reserved_4 <= bad_reserved_3;
      bad_dim_4 <= bad_dim_3;
      bad_stride_4 <= bad_stride_3;
      bad_c_end_4 <= (c_end_3 > SpadEnd);
      in_place_ok_4 <= in_place_ok_3;
      a_end_4 <= widen(a_end_base_3) + EndWidth'(a_low_3) + (EndWidth'(a_high_3) << LowWidth);
      b_end_4 <= widen(b_end_base_3) + EndWidth'(b_low_3) + (EndWidth'(b_high_3) << LowWidth);
      c_end_4 <= SpanWidth'(c_end_3);
      p_end_4 <= p_end_3;
      a_base_4 <= a_base_3;
      b_base_4 <= b_base_3;
      c_base_4 <= c_base_3;
      p_base_4 <= p_base_3;
    end
  end

  // ==========================================================================
  // Stage 5: region and overlap verdict
  // ==========================================================================
  // Overlap compares only the low SpanWidth bits of each end. They are exact
  // whenever the region check has passed, and the region code wins otherwise.
  logic                 bad_region;
  logic                 overlap_a;
  logic                 overlap_b;
  logic                 overlap_p;
  logic                 overlap_ring;
  logic                 bad_overlap;
  logic [SpanWidth-1:0] ring_end;
  logic [SpanWidth-1:0] c_low;
  logic [          7:0] code;

  function automatic logic overlaps(
      input logic [SpanWidth-1:0] lo_a, input logic [SpanWidth-1:0] hi_a,
      input logic [SpanWidth-1:0] lo_b, input logic [SpanWidth-1:0] hi_b);
    return (lo_a < hi_b) && (lo_b < hi_a);
  endfunction

  assign ring_end = SpanWidth'(ring_base) + SpanWidth'(RingSpan);

  assign bad_region = bad_stride_4 || bad_c_end_4 || (a_end_4 > SpadEnd) || (b_end_4 > SpadEnd) ||
      (EndWidth'(p_end_4) > SpadEnd);

  assign c_low = SpanWidth'(c_base_4);
  assign overlap_a = overlaps(c_low, c_end_4, SpanWidth'(a_base_4), SpanWidth'(a_end_4));
  assign overlap_b = overlaps(c_low, c_end_4, SpanWidth'(b_base_4), SpanWidth'(b_end_4));
  assign overlap_p = overlaps(c_low, c_end_4, SpanWidth'(p_base_4), p_end_4);
  assign overlap_ring = overlaps(c_low, c_end_4, SpanWidth'(ring_base), ring_end);
  assign bad_overlap = overlap_b || overlap_p || overlap_ring || (overlap_a && !in_place_ok_4);

  always_comb begin
    if (bad_opcode_4) code = ST_BAD_OPCODE;
    else if (bad_format_4) code = ST_BAD_FORMAT;
    else if (bad_reserved_4) code = ST_BAD_RESERVED;
    else if (bad_dim_4) code = ST_BAD_DIM;
    else if (bad_region) code = ST_BAD_REGION;
    else if (bad_overlap) code = ST_BAD_OVERLAP;
    else code = ST_OK;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_code <= ST_OK;
    else if (stage_valid[4]) out_code <= code;
  end

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[Stages-1:1], in_valid};
  end

  assign out_valid = stage_valid[Stages];
  assign busy      = |stage_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (Cfg.spad_beats >= 2 && Cfg.spad_beats <= (1 << AddrWidth))
    else $fatal(1, "cmx_desc_check: scratchpad size out of range");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !out_valid && !busy)
  else $error("cmx_desc_check: verdict during reset");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##Stages out_valid)
  else $error("cmx_desc_check: verdict missing");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, Stages))
  else $error("cmx_desc_check: verdict without descriptor");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_code inside {ST_OK, ST_BAD_OPCODE, ST_BAD_FORMAT, ST_BAD_RESERVED,
                                     ST_BAD_DIM, ST_BAD_REGION, ST_BAD_OVERLAP})
  else $error("cmx_desc_check: illegal verdict code");

  logic checking;
  assign checking = |stage_valid[Stages-1:1];

  assert property (@(posedge clk) disable iff (!rst_n) checking |=> $stable(ring_base))
  else $error("cmx_desc_check: ring base changed during a check");
`endif

endmodule
