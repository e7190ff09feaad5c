// ============================================================================
// cmx_post_lane.sv : post-processing pipeline of one output column
// ============================================================================
module cmx_post_lane
  import cmx_pkg::*;
#(
    parameter cmx_cfg_t Cfg = CmxCfgDefault
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     en,
    // element and channel parameters
    input  logic                     in_valid,
    input  logic [Cfg.acc_width-1:0] in_acc,
    input  logic                     in_nan,
    input  logic [             31:0] in_bias,
    input  logic [             15:0] in_scale,
    input  logic [              5:0] in_shift,
    // command fields, held while elements are in flight
    input  logic [              1:0] in_fmt,
    input  logic [              1:0] out_fmt,
    input  logic                     clamp_lo_en,
    input  logic [   ClampWidth-1:0] clamp_lo,
    input  logic                     clamp_hi_en,
    input  logic [   ClampWidth-1:0] clamp_hi,
    // converted element
    output logic                     out_valid,
    output logic [             31:0] out_data,
    output logic                     out_sat,
    output logic                     out_nan
);

  // ==========================================================================
  // Widths and format constants
  // ==========================================================================
  localparam int unsigned AccWidth = Cfg.acc_width;
  localparam int unsigned SumWidth = AccWidth + 1;
  localparam int unsigned ScaleWidth = 16;
  localparam int unsigned ProdWidth = SumWidth + ScaleWidth;
  localparam int unsigned LowWidth = (SumWidth + 1) / 2;
  localparam int unsigned HighWidth = SumWidth - LowWidth;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned FracWidth = 1 << ShiftWidth;
  localparam int unsigned LzWidth = $clog2(ProdWidth);
  localparam int unsigned ExpWidth = 10;
  localparam int unsigned EncWidth = 31;
  localparam int unsigned Stages = 9;

  // Denormalizing shifts of 5 or more all round an E4M3 value to zero, and
  // BF16 and FP32 results never reach their subnormal range.
  localparam int unsigned DenormMax = 7;
  localparam int unsigned WideWidth = ProdWidth + DenormMax;

  localparam logic signed [ExpWidth-1:0] E4LsbExp = -ExpWidth'(18);

  localparam logic [EncWidth-1:0] E4M3MaxFinite = EncWidth'('h7E);
  localparam logic [EncWidth-1:0] Bf16MaxFinite = EncWidth'('h7F7F);
  localparam logic [EncWidth-1:0] Fp32MaxFinite = EncWidth'('h7F7F_FFFF);

  localparam logic [31:0] E4M3QuietNan = 32'h0000_007F;
  localparam logic [31:0] Bf16QuietNan = 32'h0000_7FC0;
  localparam logic [31:0] Fp32QuietNan = 32'h7FC0_0000;

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [ExpWidth-1:0] exp_t;

  localparam exp_t DenormLimit = ExpWidth'(DenormMax);
  localparam exp_t TopExp = ExpWidth'(ProdWidth - 1);

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  logic [Stages:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[Stages-1:1], in_valid};
    end
  end

  assign out_valid = valid_q[Stages];

  // ==========================================================================
  // Stage 1: bias
  // ==========================================================================
  logic signed [  SumWidth-1:0] s1_sum;
  logic        [ScaleWidth-1:0] s1_scale;
  logic        [ShiftWidth-1:0] s1_shift;
  logic                         s1_nan;

  always_ff @(posedge clk) begin
    if (en) begin
      s1_sum   <= SumWidth'($signed(in_acc)) + SumWidth'($signed(in_bias));
      s1_scale <= in_scale;
      s1_shift <= in_shift;
      s1_nan   <= in_nan;
    end
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================
  logic signed [   LowWidth+ScaleWidth:0] s2_low_prod;
  logic signed [HighWidth+ScaleWidth-1:0] s2_high_prod;
  logic        [          ShiftWidth-1:0] s2_shift;
  logic                                   s2_nan;

  always_ff @(posedge clk) begin
    if (en) begin
      s2_low_prod  <= $signed({1'b0, s1_sum[LowWidth-1:0]}) * $signed(s1_scale);
      s2_high_prod <= $signed(s1_sum[SumWidth-1:LowWidth]) * $signed(s1_scale);
      s2_shift     <= s1_shift;
      s2_nan       <= s1_nan;
    end
  end

  // ==========================================================================
  // Stage 3: product sum
  // ==========================================================================
  prod_t                  s3_prod;
  logic  [ShiftWidth-1:0] s3_shift;
  logic                   s3_nan;

  always_ff @(posedge clk) begin
    if (en) begin
      s3_prod[LowWidth-1:0] <= s2_low_prod[LowWidth-1:0];
      s3_prod[ProdWidth-1:LowWidth] <= s2_high_prod + (HighWidth + ScaleWidth)'($signed(
          s2_low_prod[LowWidth+ScaleWidth:LowWidth]
      ));
      s3_shift <= s2_shift;
      s3_nan <= s2_nan;
    end
  end

  // ==========================================================================
  // Stage 4: right shift and magnitude
  // ==========================================================================
  logic signed [ProdWidth+FracWidth-1:0] s4_shifted;
  prod_t                                 s3_magnitude;

  assign s4_shifted   = $signed({s3_prod, FracWidth'(0)}) >>> s3_shift;
  assign s3_magnitude = s3_prod[ProdWidth-1] ? -s3_prod : s3_prod;

  prod_t                  s4_floor;
  logic                   s4_round;
  logic                   s4_sticky;
  prod_t                  s4_magnitude;
  logic                   s4_sign;
  logic  [ShiftWidth-1:0] s4_shift;
  logic                   s4_nan;

  always_ff @(posedge clk) begin
    if (en) begin
      s4_floor     <= s4_shifted[ProdWidth+FracWidth-1:FracWidth];
      s4_round     <= s4_shifted[FracWidth-1];
      s4_sticky    <= |s4_shifted[FracWidth-2:0];
      s4_magnitude <= s3_magnitude;
      s4_sign      <= s3_prod[ProdWidth-1];
      s4_shift     <= s3_shift;
      s4_nan       <= s3_nan;
    end
  end

  // ==========================================================================
  // Stage 5: integer rounding and float clamp decisions
  // ==========================================================================
  prod_t bound_lo;
  prod_t bound_hi;
  logic  bounds_crossed;
  logic  s4_round_up;

  assign bound_lo       = ProdWidth'($signed(clamp_lo));
  assign bound_hi       = ProdWidth'($signed(clamp_hi));
  assign bounds_crossed = $signed(clamp_lo) > $signed(clamp_hi);
  assign s4_round_up    = s4_round && (s4_sticky || s4_floor[0]);

  prod_t                  s5_rounded;
  logic                   s5_below_lo;
  logic                   s5_above_hi;
  prod_t                  s5_magnitude;
  logic                   s5_sign;
  logic  [ShiftWidth-1:0] s5_shift;
  logic                   s5_nan;

  // V = P / 2^shift lies below an integer bound exactly when its floor does,
  // and above one exactly when its ceiling does.
  always_ff @(posedge clk) begin
    if (en) begin
      s5_rounded <= s4_floor + ProdWidth'(s4_round_up);
      s5_below_lo <= s4_floor < bound_lo;
      s5_above_hi <= (s4_floor > bound_hi) || ((s4_floor == bound_hi) && (s4_round || s4_sticky));
      s5_magnitude <= s4_magnitude;
      s5_sign <= s4_sign;
      s5_shift <= s4_shift;
      s5_nan <= s4_nan;
    end
  end

  // ==========================================================================
  // Stage 6: clamp
  // ==========================================================================
  logic  int_lo_hit;
  logic  int_hi_hit;
  prod_t int_clamped;

  assign int_lo_hit = clamp_lo_en && (s5_rounded < bound_lo);
  assign int_hi_hit = clamp_hi_en && (s5_rounded > bound_hi);

  always_comb begin
    int_clamped = s5_rounded;
    if (int_lo_hit) begin
      int_clamped = (clamp_hi_en && bounds_crossed) ? bound_hi : bound_lo;
    end else if (int_hi_hit) begin
      int_clamped = bound_hi;
    end
  end

  // float operand as magnitude x 2^exponent, a bound taken exactly
  exp_t                  lsb_exp;
  logic                  flt_lo_hit;
  logic                  flt_take_lo;
  logic                  flt_take_hi;
  logic [ClampWidth-1:0] bound_abs_lo;
  logic [ClampWidth-1:0] bound_abs_hi;
  logic [ ProdWidth-1:0] flt_magnitude;
  logic                  flt_sign;
  exp_t                  flt_exp;

  assign lsb_exp      = (in_fmt == IN_E4_E4) ? E4LsbExp : '0;
  assign bound_abs_lo = clamp_lo[ClampWidth-1] ? -clamp_lo : clamp_lo;
  assign bound_abs_hi = clamp_hi[ClampWidth-1] ? -clamp_hi : clamp_hi;
  assign flt_lo_hit   = clamp_lo_en && s5_below_lo;
  assign flt_take_hi  = clamp_hi_en && (flt_lo_hit ? bounds_crossed : s5_above_hi);
  assign flt_take_lo  = flt_lo_hit && !flt_take_hi;

  always_comb begin
    if (flt_take_lo) begin
      flt_magnitude = ProdWidth'(bound_abs_lo);
      flt_sign      = clamp_lo[ClampWidth-1];
      flt_exp       = lsb_exp;
    end else if (flt_take_hi) begin
      flt_magnitude = ProdWidth'(bound_abs_hi);
      flt_sign      = clamp_hi[ClampWidth-1];
      flt_exp       = lsb_exp;
    end else begin
      flt_magnitude = s5_magnitude;
      flt_sign      = s5_sign;
      flt_exp       = lsb_exp - ExpWidth'(s5_shift);
    end
  end

  prod_t                 s6_int;
  logic  [ProdWidth-1:0] s6_magnitude;
  logic                  s6_sign;
  exp_t                  s6_exp;
  logic                  s6_nan;

  always_ff @(posedge clk) begin
    if (en) begin
      s6_int       <= int_clamped;
      s6_magnitude <= flt_magnitude;
      s6_sign      <= flt_sign;
      s6_exp       <= flt_exp;
      s6_nan       <= s5_nan;
    end
  end

  // ==========================================================================
  // Stage 7: INT8 saturation and float normalization
  // ==========================================================================
  // Guard-bit overflow test after Nord, "Cosine Modulated Filter Banks",
  // section 3.2.3: every bit above bit 7 must equal the sign bit.
  logic       int_in_range;
  logic [7:0] int_value;

  assign int_in_range = (&s6_int[ProdWidth-1:7]) || !(|s6_int[ProdWidth-1:7]);
  assign int_value = int_in_range ? s6_int[7:0] : (s6_int[ProdWidth-1] ? 8'h80 : 8'h7F);

  // leading-zero search, halving the window at each step
  logic [ProdWidth-1:0] normalized;
  logic [  LzWidth-1:0] leading_zeros;

  always_comb begin
    normalized    = s6_magnitude;
    leading_zeros = '0;
    for (int level = LzWidth - 1; level >= 0; level--) begin
      if ((normalized >> (ProdWidth - (1 << level))) == '0) begin
        normalized    = normalized << (1 << level);
        leading_zeros = leading_zeros | LzWidth'(1 << level);
      end
    end
  end

  logic [          7:0] s7_int;
  logic                 s7_int_sat;
  logic [ProdWidth-1:0] s7_normalized;
  logic [  LzWidth-1:0] s7_leading_zeros;
  logic                 s7_zero;
  logic                 s7_sign;
  exp_t                 s7_exp;
  logic                 s7_nan;

  always_ff @(posedge clk) begin
    if (en) begin
      s7_int           <= int_value;
      s7_int_sat       <= !int_in_range;
      s7_normalized    <= normalized;
      s7_leading_zeros <= leading_zeros;
      s7_zero          <= !(|s6_magnitude);
      s7_sign          <= s6_sign;
      s7_exp           <= s6_exp;
      s7_nan           <= s6_nan;
    end
  end

  // ==========================================================================
  // Stage 8: exponent, subnormal shift and rounding bits
  // ==========================================================================
  exp_t                 format_bias;
  exp_t                 biased_exp;
  logic                 subnormal;
  exp_t                 denorm_full;
  logic [          2:0] denorm;
  logic [WideWidth-1:0] denormalized;

  assign format_bias = (out_fmt == OUT_E4M3) ? ExpWidth'(7) : ExpWidth'(127);
  assign biased_exp = TopExp - ExpWidth'(s7_leading_zeros) + s7_exp + format_bias;
  assign subnormal = biased_exp < ExpWidth'(1);
  assign denorm_full = ExpWidth'(1) - biased_exp;
  assign denorm = !subnormal ? '0 : (denorm_full > DenormLimit) ? 3'(DenormMax) : denorm_full[2:0];
  assign denormalized = {s7_normalized, DenormMax'(0)} >> denorm;

  logic [EncWidth-1:0] base_enc;
  logic                fraction_lsb;
  logic                round_bit;
  logic                sticky_bit;
  logic [         7:0] field_exp;

  assign field_exp = subnormal ? 8'd0 : biased_exp[7:0];

  // the hidden bit sits at the top of denormalized and is dropped
  always_comb begin
    unique case (out_fmt)
      OUT_E4M3: begin
        base_enc     = EncWidth'({field_exp, denormalized[WideWidth-2-:3]});
        fraction_lsb = denormalized[WideWidth-4];
        round_bit    = denormalized[WideWidth-5];
        sticky_bit   = |denormalized[WideWidth-6:0];
      end
      OUT_BF16: begin
        base_enc     = EncWidth'({field_exp, denormalized[WideWidth-2-:7]});
        fraction_lsb = denormalized[WideWidth-8];
        round_bit    = denormalized[WideWidth-9];
        sticky_bit   = |denormalized[WideWidth-10:0];
      end
      default: begin
        base_enc     = EncWidth'({field_exp, denormalized[WideWidth-2-:23]});
        fraction_lsb = denormalized[WideWidth-24];
        round_bit    = denormalized[WideWidth-25];
        sticky_bit   = |denormalized[WideWidth-26:0];
      end
    endcase
  end

  logic [EncWidth-1:0] s8_base;
  logic                s8_round_up;
  logic                s8_zero;
  logic                s8_sign;
  logic [         7:0] s8_int;
  logic                s8_int_sat;
  logic                s8_nan;

  always_ff @(posedge clk) begin
    if (en) begin
      s8_base     <= base_enc;
      s8_round_up <= round_bit && (sticky_bit || fraction_lsb);
      s8_zero     <= s7_zero;
      s8_sign     <= s7_sign;
      s8_int      <= s7_int;
      s8_int_sat  <= s7_int_sat;
      s8_nan      <= s7_nan;
    end
  end

  // ==========================================================================
  // Stage 9: round, limit and pack
  // ==========================================================================
  logic [EncWidth-1:0] rounded_enc;
  logic [EncWidth-1:0] max_finite;
  logic                flt_sat;
  logic [EncWidth-1:0] limited_enc;
  logic [        31:0] packed_value;
  logic                packed_sat;

  assign rounded_enc = s8_base + EncWidth'(s8_round_up);
  assign flt_sat     = !s8_zero && (rounded_enc > max_finite);
  assign limited_enc = flt_sat ? max_finite : rounded_enc;

  always_comb begin
    unique case (out_fmt)
      OUT_E4M3: max_finite = E4M3MaxFinite;
      OUT_BF16: max_finite = Bf16MaxFinite;
      default:  max_finite = Fp32MaxFinite;
    endcase
  end

  // an exact zero is +0, and a value that rounds to zero keeps its sign
  always_comb begin
    packed_sat = 1'b0;
    unique case (out_fmt)
      OUT_I8: begin
        packed_value = {24'd0, s8_int};
        packed_sat   = s8_int_sat;
        if (s8_nan) begin
          packed_value = '0;
          packed_sat   = 1'b0;
        end
      end
      OUT_E4M3: begin
        packed_value = s8_zero ? '0 : {24'd0, s8_sign, limited_enc[6:0]};
        packed_sat   = flt_sat;
        if (s8_nan) begin
          packed_value = E4M3QuietNan;
          packed_sat   = 1'b0;
        end
      end
      OUT_BF16: begin
        packed_value = s8_zero ? '0 : {16'd0, s8_sign, limited_enc[14:0]};
        packed_sat   = flt_sat;
        if (s8_nan) begin
          packed_value = Bf16QuietNan;
          packed_sat   = 1'b0;
        end
      end
      default: begin
        packed_value = s8_zero ? '0 : {s8_sign, limited_enc[30:0]};
        packed_sat   = flt_sat;
        if (s8_nan) begin
          packed_value = Fp32QuietNan;
          packed_sat   = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_data <= packed_value;
      out_sat  <= packed_sat;
      out_nan  <= s8_nan;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (AccWidth >= 40 && AccWidth <= 56)
    else $fatal(1, "cmx_post_lane: acc_width out of range");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !(out_sat && out_nan))
  else $error("cmx_post_lane: NaN output counted as saturation");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !en && !flush |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_sat
  ))
  else $error("cmx_post_lane: output changed while stalled");
`endif

endmodule
