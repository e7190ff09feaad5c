// ============================================================================
// cmx_fp_encode.sv : internal float to FP32, BF16 or E4M3
// ============================================================================
module cmx_fp_encode
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic           clk,
    input  logic    [ 1:0] fmt,
    input  cmx_vf_t        value,
    output logic    [31:0] raw,
    output logic           saturated
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned ShiftMax = SigWidth + 1;
  localparam int unsigned WideWidth = 2 * SigWidth + 2;
  localparam int unsigned CodeWidth = 31;
  localparam int unsigned ExpCalcWidth = VfExpWidth + 2;

  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;

  localparam logic [CodeWidth-1:0] Fp32MaxCode = CodeWidth'('h7F7F_FFFF);
  localparam logic [CodeWidth-1:0] Bf16MaxCode = CodeWidth'('h7F7F);
  localparam logic [CodeWidth-1:0] E4M3MaxCode = CodeWidth'('h7E);

  // ==========================================================================
  // Stage 1: format limits and denormalizing shift
  // ==========================================================================
  exp_calc_t                  unbiased;
  exp_calc_t                  min_exp;
  exp_calc_t                  max_exp;
  exp_calc_t                  format_bias;
  logic      [ShiftWidth-1:0] drop_bits;
  exp_calc_t                  below;
  exp_calc_t                  shift_full;
  logic      [ShiftWidth-1:0] shift;

  assign unbiased = exp_calc_t'(value.exp) - exp_calc_t'(VfBias);

  always_comb begin
    unique case (fmt)
      VFMT_FP32: begin
        min_exp     = -exp_calc_t'(126);
        max_exp     = exp_calc_t'(127);
        format_bias = exp_calc_t'(127);
        drop_bits   = ShiftWidth'(0);
      end
      VFMT_BF16: begin
        min_exp     = -exp_calc_t'(126);
        max_exp     = exp_calc_t'(127);
        format_bias = exp_calc_t'(127);
        drop_bits   = ShiftWidth'(16);
      end
      default: begin
        min_exp     = -exp_calc_t'(6);
        max_exp     = exp_calc_t'(8);
        format_bias = exp_calc_t'(7);
        drop_bits   = ShiftWidth'(20);
      end
    endcase
  end

  // Values below the smallest normal keep their exponent at the minimum and
  // shift the significand further right. Shifts past the significand and its
  // round bit all round to zero, so the shift is capped.
  assign below = min_exp - unbiased;
  assign shift_full = exp_calc_t'(drop_bits) + (below > 0 ? below : '0);
  assign shift      = shift_full > exp_calc_t'(ShiftMax) ? ShiftWidth'(ShiftMax) :
                      shift_full[ShiftWidth-1:0];

  logic [WideWidth-1:0] shifted;

  assign shifted = {1'b1, value.man, (SigWidth + 2)'(0)} >> shift;

  logic [VfManWidth-1:0] s1_kept;
  logic                  s1_round;
  logic                  s1_sticky;
  logic [           7:0] s1_exp_field;
  logic                  s1_sign;
  logic                  s1_nan;
  logic                  s1_inf;
  logic                  s1_zero;
  logic                  s1_over;
  logic [           1:0] s1_fmt;

  always_ff @(posedge clk) begin
    s1_kept      <= shifted[WideWidth-2-:VfManWidth];
    s1_round     <= shifted[SigWidth+1];
    s1_sticky    <= |shifted[SigWidth:0];
    s1_exp_field <= below > 0 ? 8'd0 : 8'(unbiased + format_bias);
    s1_sign      <= value.sign;
    s1_nan       <= value.exp == '1 && value.man != '0;
    s1_inf       <= value.exp == '1 && value.man == '0;
    s1_zero      <= value.exp == '0;
    s1_over      <= unbiased > max_exp;
    s1_fmt       <= fmt;
  end

  // ==========================================================================
  // Stage 2: rounding, saturation and packing
  // ==========================================================================
  // The rounding increment is added to the exponent and fraction together,
  // so a carry out of the fraction raises the exponent, and a subnormal that
  // rounds up to the smallest normal gets its exponent field of one.
  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] max_code;
  logic                 round_up;
  logic [CodeWidth-1:0] rounded;
  logic                 too_large;

  always_comb begin
    unique case (s1_fmt)
      VFMT_FP32: begin
        code     = {s1_exp_field, s1_kept[22:0]};
        max_code = Fp32MaxCode;
      end
      VFMT_BF16: begin
        code     = CodeWidth'({s1_exp_field, s1_kept[6:0]});
        max_code = Bf16MaxCode;
      end
      default: begin
        code     = CodeWidth'({s1_exp_field[3:0], s1_kept[2:0]});
        max_code = E4M3MaxCode;
      end
    endcase
  end

  assign round_up  = s1_round && (s1_sticky || s1_kept[0]);
  assign rounded   = code + CodeWidth'(round_up);
  assign too_large = s1_inf || s1_over || rounded > max_code;

  logic [CodeWidth-1:0] magnitude;
  logic [         31:0] packed_value;

  always_comb begin
    magnitude = too_large ? max_code : rounded;
    if (s1_zero) begin
      magnitude = '0;
    end
    unique case (s1_fmt)
      VFMT_FP32: packed_value = {s1_sign, magnitude};
      VFMT_BF16: packed_value = {16'd0, s1_sign, magnitude[14:0]};
      default:   packed_value = {24'd0, s1_sign, magnitude[6:0]};
    endcase
    if (s1_nan) begin
      unique case (s1_fmt)
        VFMT_FP32: packed_value = 32'h7FC0_0000;
        VFMT_BF16: packed_value = 32'h0000_7FC0;
        default:   packed_value = 32'h0000_007F;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    raw       <= packed_value;
    saturated <= too_large && !s1_nan && !s1_zero;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk)
      (value.exp == '1 && value.man != '0) |-> ##FpEncodeLatency !saturated)
  else $error("cmx_fp_encode: NaN counted as saturation");

  assert property (@(posedge clk)
      (value.exp == '1 && value.man == '0) |-> ##FpEncodeLatency saturated)
  else $error("cmx_fp_encode: infinity not counted as saturation");
`endif

endmodule
