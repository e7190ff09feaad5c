// ============================================================================
// cmx_fp_from_fixed.sv : row sum to internal float
// ============================================================================
module cmx_fp_from_fixed
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic                          clk,
    input  logic signed [RowSumWidth-1:0] sum,
    input  logic signed [           11:0] scale,
    output cmx_vf_t                       value
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned LzWidth = $clog2(RowSumWidth);
  localparam int unsigned ExpCalcWidth = 14;

  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;

  // Biased exponent of the top bit of the sum at scale 0
  localparam exp_calc_t TopExp = exp_calc_t'(VfBias + RowSumWidth - 1 - SumFrac);

  // ==========================================================================
  // Stage 1: magnitude
  // ==========================================================================
  logic      [RowSumWidth-1:0] s1_magnitude;
  logic                        s1_sign;
  exp_calc_t                   s1_exp;

  always_ff @(posedge clk) begin
    s1_magnitude <= sum[RowSumWidth-1] ? -sum : sum;
    s1_sign      <= sum[RowSumWidth-1];
    s1_exp       <= exp_calc_t'(scale) + TopExp;
  end

  // ==========================================================================
  // Stage 2: normalization
  // ==========================================================================
  // leading-zero search, halving the window at each step
  logic [RowSumWidth-1:0] left_shifted;
  logic [    LzWidth-1:0] leading_zeros;

  always_comb begin
    left_shifted  = s1_magnitude;
    leading_zeros = '0;
    for (int level = LzWidth - 1; level >= 0; level--) begin
      if ((left_shifted >> (RowSumWidth - (1 << level))) == '0) begin
        left_shifted  = left_shifted << (1 << level);
        leading_zeros = leading_zeros | LzWidth'(1 << level);
      end
    end
  end

  logic      [SigWidth-1:0] s2_sig;
  logic                     s2_round;
  logic                     s2_sticky;
  exp_calc_t                s2_exp;
  logic                     s2_sign;
  logic                     s2_zero;

  always_ff @(posedge clk) begin
    s2_sig    <= left_shifted[RowSumWidth-1-:SigWidth];
    s2_round  <= left_shifted[RowSumWidth-1-SigWidth];
    s2_sticky <= |left_shifted[RowSumWidth-2-SigWidth:0];
    s2_exp    <= s1_exp - exp_calc_t'(leading_zeros);
    s2_sign   <= s1_sign;
    s2_zero   <= s1_magnitude == '0;
  end

  // ==========================================================================
  // Stage 3: rounding and range
  // ==========================================================================
  logic                   round_up;
  logic      [SigWidth:0] rounded;
  exp_calc_t              rounded_exp;
  cmx_vf_t                result;

  assign round_up    = s2_round && (s2_sticky || s2_sig[0]);
  assign rounded     = {1'b0, s2_sig} + (SigWidth + 1)'(round_up);
  assign rounded_exp = s2_exp + exp_calc_t'(rounded[SigWidth]);

  always_comb begin
    result = '{sign: s2_sign, exp: rounded_exp[VfExpWidth-1:0], man: rounded[VfManWidth-1:0]};
    if (s2_zero) begin
      result = VfZero;
    end else if (rounded_exp >= exp_calc_t'(2 ** VfExpWidth - 1)) begin
      result = '{sign: s2_sign, exp: '1, man: '0};
    end else if (rounded_exp <= 0) begin
      result = '{sign: s2_sign, exp: '0, man: '0};
    end
  end

  always_ff @(posedge clk) begin
    value <= result;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk) (sum == '0) |-> ##FpFromFixedLatency value == VfZero)
  else $error("cmx_fp_from_fixed: zero sum did not give +0");
`endif

endmodule
