// ============================================================================
// cmx_fp_decode.sv : FP32, BF16 and E4M3 to internal float
// ============================================================================
module cmx_fp_decode
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic           clk,
    input  logic    [ 1:0] fmt,
    input  logic    [31:0] raw,
    input  logic           flush_subnormal,
    output cmx_vf_t        value,
    output logic           is_nan,
    output logic           is_inf,
    output logic           is_subnormal
);

  localparam int unsigned LzWidth = 5;

  // Biased internal exponent of the smallest normal of each format, and of
  // the top fraction bit of a subnormal
  localparam int unsigned Fp32Offset = VfBias - 127;
  localparam int unsigned E4M3Offset = VfBias - 7;

  // ==========================================================================
  // Field split
  // ==========================================================================
  logic                  sign;
  logic [           7:0] exp_field;
  logic [VfManWidth-1:0] fraction;
  logic                  exp_max;
  logic [VfExpWidth-1:0] normal_exp;

  always_comb begin
    unique case (fmt)
      VFMT_FP32: begin
        sign       = raw[31];
        exp_field  = raw[30:23];
        fraction   = raw[22:0];
        exp_max    = raw[30:23] == 8'hFF;
        normal_exp = VfExpWidth'(raw[30:23]) + VfExpWidth'(Fp32Offset);
      end
      VFMT_BF16: begin
        sign       = raw[15];
        exp_field  = raw[14:7];
        fraction   = {raw[6:0], 16'd0};
        exp_max    = raw[14:7] == 8'hFF;
        normal_exp = VfExpWidth'(raw[14:7]) + VfExpWidth'(Fp32Offset);
      end
      default: begin
        sign       = raw[7];
        exp_field  = {4'd0, raw[6:3]};
        fraction   = {raw[2:0], 20'd0};
        exp_max    = raw[6:0] == 7'h7F;
        normal_exp = VfExpWidth'(raw[6:3]) + VfExpWidth'(E4M3Offset);
      end
    endcase
  end

  // ==========================================================================
  // Subnormal normalization
  // ==========================================================================
  // The value of a subnormal is 0.fraction at the exponent of the smallest
  // normal, so the leading one moves to the hidden bit and the exponent
  // drops by the shift.
  logic [VfManWidth-1:0] left_shifted;
  logic [   LzWidth-1:0] leading_zeros;
  logic [VfManWidth-1:0] subnormal_man;
  logic [VfExpWidth-1:0] subnormal_exp;

  always_comb begin
    left_shifted  = fraction;
    leading_zeros = '0;
    for (int level = LzWidth - 1; level >= 0; level--) begin
      if ((left_shifted >> (VfManWidth - (1 << level))) == '0) begin
        left_shifted  = left_shifted << (1 << level);
        leading_zeros = leading_zeros | LzWidth'(1 << level);
      end
    end
  end

  assign subnormal_man = {left_shifted[VfManWidth-2:0], 1'b0};
  assign subnormal_exp = normal_exp - VfExpWidth'(leading_zeros);

  // ==========================================================================
  // Classes and value
  // ==========================================================================
  logic    zero_exp;
  logic    nan_code;
  logic    inf_code;
  logic    subnormal;
  cmx_vf_t decoded;

  assign zero_exp  = exp_field == '0;
  assign nan_code  = exp_max && (fmt == VFMT_E4M3 || fraction != '0);
  assign inf_code  = exp_max && fmt != VFMT_E4M3 && fraction == '0;
  assign subnormal = zero_exp && fraction != '0;

  always_comb begin
    decoded = '{sign: sign, exp: normal_exp, man: fraction};
    if (nan_code) begin
      decoded = VfNan;
    end else if (inf_code) begin
      decoded = '{sign: sign, exp: '1, man: '0};
    end else if (zero_exp && (fraction == '0 || (flush_subnormal && fmt != VFMT_E4M3))) begin
      decoded = '{sign: sign, exp: '0, man: '0};
    end else if (subnormal) begin
      decoded = '{sign: sign, exp: subnormal_exp, man: subnormal_man};
    end
  end

  always_ff @(posedge clk) begin
    value        <= decoded;
    is_nan       <= nan_code;
    is_inf       <= inf_code;
    is_subnormal <= subnormal;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk) 1'b1 |-> ##FpDecodeLatency !(is_nan && is_inf))
  else $error("cmx_fp_decode: input both NaN and infinity");

  assert property (@(posedge clk)
      (fmt == VFMT_E4M3 && raw[6:0] == 7'h7F) |-> ##FpDecodeLatency value == VfNan)
  else $error("cmx_fp_decode: E4M3 NaN code not decoded as NaN");
`endif

endmodule
