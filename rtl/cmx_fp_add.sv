// ============================================================================
// cmx_fp_add.sv : internal float add, four stages
// ============================================================================
module cmx_fp_add
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t a,
    input  cmx_vf_t b,
    output cmx_vf_t sum
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned ExtWidth = SigWidth + 3;  // guard, round and sticky
  localparam int unsigned SumWidth = ExtWidth + 1;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned AlignWidth = SigWidth + 31;
  localparam int unsigned LzWidth = 5;
  localparam int unsigned ExpCalcWidth = VfExpWidth + 2;

  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;

  // ==========================================================================
  // Stage 1: classes, magnitude order and exponent difference
  // ==========================================================================
  logic                     a_nan;
  logic                     b_nan;
  logic                     a_inf;
  logic                     b_inf;
  logic    [   VfWidth-2:0] a_magnitude;
  logic    [   VfWidth-2:0] b_magnitude;
  logic                     swap;
  cmx_vf_t                  larger;
  logic    [VfExpWidth-1:0] smaller_exp;
  logic    [VfManWidth-1:0] smaller_man;
  logic    [VfExpWidth-1:0] exp_diff;

  assign a_nan       = a.exp == '1 && a.man != '0;
  assign b_nan       = b.exp == '1 && b.man != '0;
  assign a_inf       = a.exp == '1 && a.man == '0;
  assign b_inf       = b.exp == '1 && b.man == '0;
  assign a_magnitude = {a.exp, a.exp == '0 ? VfManWidth'(0) : a.man};
  assign b_magnitude = {b.exp, b.exp == '0 ? VfManWidth'(0) : b.man};
  assign swap        = b_magnitude > a_magnitude;
  assign larger      = swap ? b : a;
  assign smaller_exp = swap ? a.exp : b.exp;
  assign smaller_man = swap ? a.man : b.man;
  assign exp_diff    = larger.exp - smaller_exp;

  logic                  s1_sign;
  logic [VfExpWidth-1:0] s1_exp;
  logic [  SigWidth-1:0] s1_large_sig;
  logic [  SigWidth-1:0] s1_small_sig;
  logic [ShiftWidth-1:0] s1_shift;
  logic                  s1_subtract;
  logic                  s1_zero_sign;
  logic                  s1_nan;
  logic                  s1_inf;
  logic                  s1_inf_sign;

  always_ff @(posedge clk) begin
    s1_sign      <= larger.sign;
    s1_exp       <= larger.exp;
    s1_large_sig <= {larger.exp != '0, larger.man};
    s1_small_sig <= smaller_exp == '0 ? '0 : {1'b1, smaller_man};
    s1_shift     <= exp_diff > VfExpWidth'(31) ? '1 : exp_diff[ShiftWidth-1:0];
    s1_subtract  <= a.sign ^ b.sign;
    s1_zero_sign <= a.sign & b.sign;
    s1_nan       <= a_nan || b_nan || (a_inf && b_inf && (a.sign != b.sign));
    s1_inf       <= a_inf || b_inf;
    s1_inf_sign  <= a_inf ? a.sign : b.sign;
  end

  // ==========================================================================
  // Stage 2: alignment and significand add
  // ==========================================================================
  logic [AlignWidth-1:0] aligned;
  logic [  ExtWidth-1:0] small_ext;
  logic [  SumWidth-1:0] large_ext;

  assign aligned   = {s1_small_sig, 31'd0} >> s1_shift;
  assign small_ext = {aligned[AlignWidth-1-:ExtWidth-1], |aligned[AlignWidth-ExtWidth:0]};
  assign large_ext = {1'b0, s1_large_sig, 3'b000};

  logic [  SumWidth-1:0] s2_sum;
  logic                  s2_sign;
  logic [VfExpWidth-1:0] s2_exp;
  logic                  s2_zero_sign;
  logic                  s2_nan;
  logic                  s2_inf;
  logic                  s2_inf_sign;

  always_ff @(posedge clk) begin
    s2_sum <= s1_subtract ? large_ext - SumWidth'(small_ext) : large_ext + SumWidth'(small_ext);
    s2_sign <= s1_sign;
    s2_exp <= s1_exp;
    s2_zero_sign <= s1_zero_sign;
    s2_nan <= s1_nan;
    s2_inf <= s1_inf;
    s2_inf_sign <= s1_inf_sign;
  end

  // ==========================================================================
  // Stage 3: normalization
  // ==========================================================================
  // leading-zero search, halving the window at each step
  logic [ExtWidth-1:0] left_shifted;
  logic [ LzWidth-1:0] leading_zeros;

  always_comb begin
    left_shifted  = s2_sum[ExtWidth-1:0];
    leading_zeros = '0;
    for (int level = LzWidth - 1; level >= 0; level--) begin
      if ((left_shifted >> (ExtWidth - (1 << level))) == '0) begin
        left_shifted  = left_shifted << (1 << level);
        leading_zeros = leading_zeros | LzWidth'(1 << level);
      end
    end
  end

  logic      [SigWidth-1:0] s3_sig;
  logic                     s3_round;
  logic                     s3_sticky;
  exp_calc_t                s3_exp;
  logic                     s3_exact_zero;
  logic                     s3_sign;
  logic                     s3_zero_sign;
  logic                     s3_nan;
  logic                     s3_inf;
  logic                     s3_inf_sign;

  always_ff @(posedge clk) begin
    if (s2_sum[SumWidth-1]) begin
      s3_sig    <= s2_sum[SumWidth-1-:SigWidth];
      s3_round  <= s2_sum[3];
      s3_sticky <= |s2_sum[2:0];
      s3_exp    <= exp_calc_t'(s2_exp) + exp_calc_t'(1);
    end else begin
      s3_sig    <= left_shifted[ExtWidth-1-:SigWidth];
      s3_round  <= left_shifted[2];
      s3_sticky <= |left_shifted[1:0];
      s3_exp    <= exp_calc_t'(s2_exp) - exp_calc_t'(leading_zeros);
    end
    s3_exact_zero <= s2_sum == '0;
    s3_sign       <= s2_sign;
    s3_zero_sign  <= s2_zero_sign;
    s3_nan        <= s2_nan;
    s3_inf        <= s2_inf;
    s3_inf_sign   <= s2_inf_sign;
  end

  // ==========================================================================
  // Stage 4: rounding and range
  // ==========================================================================
  logic                   round_up;
  logic      [SigWidth:0] rounded;
  exp_calc_t              rounded_exp;
  cmx_vf_t                result;

  assign round_up    = s3_round && (s3_sticky || s3_sig[0]);
  assign rounded     = {1'b0, s3_sig} + (SigWidth + 1)'(round_up);
  assign rounded_exp = s3_exp + exp_calc_t'(rounded[SigWidth]);

  always_comb begin
    result = '{sign: s3_sign, exp: rounded_exp[VfExpWidth-1:0], man: rounded[VfManWidth-1:0]};
    if (s3_nan) begin
      result = VfNan;
    end else if (s3_inf) begin
      result = '{sign: s3_inf_sign, exp: '1, man: '0};
    end else if (s3_exact_zero) begin
      result = '{sign: s3_zero_sign, exp: '0, man: '0};
    end else if (rounded_exp >= exp_calc_t'(2 ** VfExpWidth - 1)) begin
      result = '{sign: s3_sign, exp: '1, man: '0};
    end else if (rounded_exp <= 0) begin
      result = '{sign: s3_sign, exp: '0, man: '0};
    end
  end

  always_ff @(posedge clk) begin
    sum <= result;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk) (a.exp == '1 && a.man != '0) |-> ##FpAddLatency sum == VfNan)
  else $error("cmx_fp_add: NaN operand did not give NaN");

  assert property (@(posedge clk)
      (b.exp == '0 && a.exp != '0 && a.exp != '1) |-> ##FpAddLatency sum == $past(
      a, FpAddLatency
  ))
  else $error("cmx_fp_add: adding zero changed the operand");
`endif

endmodule
