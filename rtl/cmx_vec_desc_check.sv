// ============================================================================
// cmx_vec_desc_check.sv : pipelined vector descriptor validation
// ============================================================================
module cmx_vec_desc_check
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg = CmxVecCfgDefault
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  cmx_vec_desc_t        in_desc,
    input  logic          [15:0] ring_base,
    output logic                 out_valid,
    output logic          [ 7:0] out_code,
    output logic                 busy
);

  localparam int unsigned Stages = 5;
  localparam int unsigned EndWidth = 40;
  localparam int unsigned SpanWidth = $clog2(Cfg.spad_beats) + 1;
  localparam int unsigned RowBeatsWidth = VecBeatCntWidth;
  localparam int unsigned ProdWidth = 2 * AddrWidth;
  localparam int unsigned RingSpan = 64;

  localparam logic [EndWidth-1:0] SpadEnd = EndWidth'(Cfg.spad_beats);
  localparam logic [VecCountWidth-1:0] MaxRows = VecCountWidth'(VecMaxRows);
  localparam logic [VecCountWidth-1:0] MaxLenSoftmax = VecCountWidth'(VecMaxLenSoftmax);
  localparam logic [VecCountWidth-1:0] MaxLenNorm = VecCountWidth'(VecMaxLenNorm);

  typedef logic [EndWidth-1:0] end_t;

  // Beats that hold count elements of 2^shift bytes each
  function automatic logic [RowBeatsWidth-1:0] beats_of(input logic [VecCountWidth-1:0] count,
                                                        input logic [1:0] shift);
    logic [VecCountWidth+2:0] bytes;
    bytes = (VecCountWidth + 3)'(count) << shift;
    return RowBeatsWidth'((bytes + (VecCountWidth + 3)'(BeatBytes - 1)) >> $clog2(BeatBytes));
  endfunction

  function automatic logic [1:0] byte_shift(input logic [1:0] fmt);
    unique case (fmt)
      VFMT_FP32: return 2'd2;
      VFMT_BF16: return 2'd1;
      default:   return 2'd0;
    endcase
  endfunction

  function automatic logic overlaps(
      input logic [SpanWidth-1:0] lo_a, input logic [SpanWidth-1:0] hi_a,
      input logic [SpanWidth-1:0] lo_b, input logic [SpanWidth-1:0] hi_b);
    return (lo_a < hi_b) && (lo_b < hi_a);
  endfunction

  logic [         Stages:1] stage_valid;

  // ==========================================================================
  // Stage 1: field checks and row lengths
  // ==========================================================================
  logic                     is_softmax;
  logic                     is_norm;
  logic [            255:0] rsvd_mask;
  logic [VecCountWidth-1:0] len_limit;
  logic                     dims_ok;
  logic                     scale_ok;
  logic                     eps_ok;
  logic [              1:0] in_shift;
  logic [              1:0] out_shift;

  logic                     bad_opcode_1;
  logic                     bad_format_1;
  logic                     bad_reserved_1;
  logic                     bad_dim_1;
  logic                     bad_field_1;
  logic                     is_norm_1;
  logic                     is_layernorm_1;
  logic                     multi_row_1;
  logic                     in_place_ok_1;
  logic [    AddrWidth-1:0] rows_less_1;
  logic [    AddrWidth-1:0] x_base_1;
  logic [    AddrWidth-1:0] y_base_1;
  logic [    AddrWidth-1:0] p_base_1;
  logic [    AddrWidth-1:0] x_stride_1;
  logic [    AddrWidth-1:0] y_stride_1;
  logic [RowBeatsWidth-1:0] x_row_1;
  logic [RowBeatsWidth-1:0] y_row_1;
  logic [RowBeatsWidth-1:0] p_row_1;

  assign is_softmax = in_desc.opcode == VOP_SOFTMAX;
  assign is_norm = in_desc.opcode == VOP_LAYERNORM || in_desc.opcode == VOP_RMSNORM;
  assign len_limit = is_softmax ? MaxLenSoftmax : MaxLenNorm;
  assign in_shift = byte_shift(in_desc.in_fmt);
  assign out_shift = byte_shift(in_desc.out_fmt);

  always_comb begin
    rsvd_mask = VecRsvdMaskCommon;
    if (is_norm) rsvd_mask |= VecRsvdMaskNorm;
    else rsvd_mask |= VecRsvdMaskSoftmax | (in_desc.causal ? '0 : VecRsvdMaskNoCausal);
  end

  assign dims_ok = in_desc.rows != '0 && in_desc.rows <= MaxRows && in_desc.len != '0 &&
      in_desc.len <= len_limit;

  // FP32 scale normal of either sign, eps positive and finite
  assign scale_ok = in_desc.scale[30:23] != 8'h00 && in_desc.scale[30:23] != 8'hFF;
  assign eps_ok = !in_desc.eps[31] && in_desc.eps[30:23] != 8'hFF;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      bad_opcode_1 <= !is_softmax && !is_norm;
      bad_format_1 <= in_desc.in_fmt == 2'd3 || in_desc.out_fmt == 2'd3;
      bad_reserved_1 <= |(in_desc & rsvd_mask);
      bad_dim_1 <= !dims_ok;
      bad_field_1 <= is_norm ? !eps_ok : !scale_ok;
      is_norm_1 <= is_norm;
      is_layernorm_1 <= in_desc.opcode == VOP_LAYERNORM;
      multi_row_1 <= in_desc.rows > VecCountWidth'(1);
      in_place_ok_1  <= in_desc.in_place && in_desc.y_base == in_desc.x_base &&
          in_desc.y_stride == in_desc.x_stride && out_shift <= in_shift;
      rows_less_1 <= AddrWidth'(in_desc.rows - 1'b1);
      x_base_1 <= in_desc.x_base;
      y_base_1 <= in_desc.y_base;
      p_base_1 <= in_desc.p_base;
      x_stride_1 <= in_desc.x_stride;
      y_stride_1 <= in_desc.y_stride;
      x_row_1 <= beats_of(in_desc.len, in_shift);
      y_row_1 <= beats_of(in_desc.len, out_shift);
      p_row_1 <= beats_of(in_desc.len, 2'd1);
    end
  end

  // ==========================================================================
  // Stage 2: stride products, region starts and P end
  // ==========================================================================
  logic                 bad_opcode_2;
  logic                 bad_format_2;
  logic                 bad_reserved_2;
  logic                 bad_dim_2;
  logic                 bad_field_2;
  logic                 bad_stride_2;
  logic                 is_norm_2;
  logic                 in_place_ok_2;
  logic [ProdWidth-1:0] x_prod_2;
  logic [ProdWidth-1:0] y_prod_2;
  logic [SpanWidth-1:0] x_first_end_2;
  logic [SpanWidth-1:0] y_first_end_2;
  logic [SpanWidth-1:0] p_end_2;
  logic [AddrWidth-1:0] x_base_2;
  logic [AddrWidth-1:0] y_base_2;
  logic [AddrWidth-1:0] p_base_2;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      bad_opcode_2 <= bad_opcode_1;
      bad_format_2 <= bad_format_1;
      bad_reserved_2 <= bad_reserved_1;
      bad_dim_2 <= bad_dim_1;
      bad_field_2 <= bad_field_1;
      bad_stride_2   <= multi_row_1 && (x_stride_1 < AddrWidth'(x_row_1) ||
          y_stride_1 < AddrWidth'(y_row_1));
      is_norm_2 <= is_norm_1;
      in_place_ok_2 <= in_place_ok_1;
      x_prod_2 <= ProdWidth'(rows_less_1) * ProdWidth'(x_stride_1);
      y_prod_2 <= ProdWidth'(rows_less_1) * ProdWidth'(y_stride_1);
      x_first_end_2 <= SpanWidth'(x_base_1) + SpanWidth'(x_row_1);
      y_first_end_2 <= SpanWidth'(y_base_1) + SpanWidth'(y_row_1);
      p_end_2        <= SpanWidth'(p_base_1) + (is_layernorm_1 ? SpanWidth'(p_row_1) << 1 :
          SpanWidth'(p_row_1));
      x_base_2 <= x_base_1;
      y_base_2 <= y_base_1;
      p_base_2 <= p_base_1;
    end
  end

  // ==========================================================================
  // Stage 3: region ends
  // ==========================================================================
  logic                 bad_opcode_3;
  logic                 bad_format_3;
  logic                 bad_reserved_3;
  logic                 bad_dim_3;
  logic                 bad_field_3;
  logic                 bad_stride_3;
  logic                 is_norm_3;
  logic                 in_place_ok_3;
  end_t                 x_end_3;
  end_t                 y_end_3;
  logic [SpanWidth-1:0] p_end_3;
  logic [AddrWidth-1:0] x_base_3;
  logic [AddrWidth-1:0] y_base_3;
  logic [AddrWidth-1:0] p_base_3;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      bad_opcode_3   <= bad_opcode_2;
      bad_format_3   <= bad_format_2;
      bad_reserved_3 <= bad_reserved_2;
      bad_dim_3      <= bad_dim_2;
      bad_field_3    <= bad_field_2;
      bad_stride_3   <= bad_stride_2;
      is_norm_3      <= is_norm_2;
      in_place_ok_3  <= in_place_ok_2;
      x_end_3        <= end_t'(x_first_end_2) + end_t'(x_prod_2);
      y_end_3        <= end_t'(y_first_end_2) + end_t'(y_prod_2);
      p_end_3        <= p_end_2;
      x_base_3       <= x_base_2;
      y_base_3       <= y_base_2;
      p_base_3       <= p_base_2;
    end
  end

  // ==========================================================================
  // Stage 4: region and overlap flags
  // ==========================================================================
  // Overlap compares only the low SpanWidth bits of each end. They are exact
  // whenever the region check has passed, and the region code wins otherwise.
  logic                 bad_opcode_4;
  logic                 bad_format_4;
  logic                 bad_reserved_4;
  logic                 bad_dim_4;
  logic                 bad_field_4;
  logic                 bad_region_4;
  logic                 bad_overlap_4;
  logic [SpanWidth-1:0] ring_end;
  logic [SpanWidth-1:0] y_low;
  logic [SpanWidth-1:0] y_high;
  logic                 overlap_x;
  logic                 overlap_p;
  logic                 overlap_ring;

  assign ring_end = SpanWidth'(ring_base) + SpanWidth'(RingSpan);
  assign y_low = SpanWidth'(y_base_3);
  assign y_high = SpanWidth'(y_end_3);
  assign overlap_x = overlaps(y_low, y_high, SpanWidth'(x_base_3), SpanWidth'(x_end_3));
  assign overlap_p = is_norm_3 && overlaps(y_low, y_high, SpanWidth'(p_base_3), p_end_3);
  assign overlap_ring = overlaps(y_low, y_high, SpanWidth'(ring_base), ring_end);

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      bad_opcode_4 <= bad_opcode_3;
      bad_format_4 <= bad_format_3;
      bad_reserved_4 <= bad_reserved_3;
      bad_dim_4 <= bad_dim_3;
      bad_field_4 <= bad_field_3;
      bad_region_4   <= bad_stride_3 || x_end_3 > SpadEnd || y_end_3 > SpadEnd ||
          (is_norm_3 && end_t'(p_end_3) > SpadEnd);
      bad_overlap_4 <= overlap_p || overlap_ring || (overlap_x && !in_place_ok_3);
    end
  end

  // ==========================================================================
  // Stage 5: verdict
  // ==========================================================================
  logic [7:0] code;

  always_comb begin
    if (bad_opcode_4) code = ST_BAD_OPCODE;
    else if (bad_format_4) code = ST_BAD_FORMAT;
    else if (bad_reserved_4) code = ST_BAD_RESERVED;
    else if (bad_dim_4) code = ST_BAD_DIM;
    else if (bad_field_4) code = ST_BAD_FIELD;
    else if (bad_region_4) code = ST_BAD_REGION;
    else if (bad_overlap_4) code = ST_BAD_OVERLAP;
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
    else $fatal(1, "cmx_vec_desc_check: scratchpad size out of range");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !out_valid && !busy)
  else $error("cmx_vec_desc_check: verdict during reset");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##Stages out_valid)
  else $error("cmx_vec_desc_check: verdict missing");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, Stages))
  else $error("cmx_vec_desc_check: verdict without descriptor");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_code inside {ST_OK, ST_BAD_OPCODE, ST_BAD_FORMAT, ST_BAD_RESERVED,
                                     ST_BAD_DIM, ST_BAD_FIELD, ST_BAD_REGION, ST_BAD_OVERLAP})
  else $error("cmx_vec_desc_check: illegal verdict code");

  logic checking;
  assign checking = |stage_valid[Stages-1:1];

  assert property (@(posedge clk) disable iff (!rst_n) checking |=> $stable(ring_base))
  else $error("cmx_vec_desc_check: ring base changed during a check");
`endif

endmodule
