// ============================================================================
// cmx_fp_mul.sv : internal float multiply, three stages
// ============================================================================
module cmx_fp_mul
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t a,
    input  cmx_vf_t b,
    output cmx_vf_t product
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned ProdWidth = 2 * SigWidth;
  localparam int unsigned HalfWidth = SigWidth / 2;
  localparam int unsigned ExpSumWidth = VfExpWidth + 2;

  typedef logic signed [ExpSumWidth-1:0] exp_sum_t;

  // ==========================================================================
  // Stage 1: classes, exponent sum and partial products
  // ==========================================================================
  logic a_zero;
  logic b_zero;
  logic a_special;
  logic b_special;

  assign a_zero    = a.exp == '0;
  assign b_zero    = b.exp == '0;
  assign a_special = a.exp == '1;
  assign b_special = b.exp == '1;

  logic [SigWidth-1:0] a_sig;
  logic [SigWidth-1:0] b_sig;

  assign a_sig = {1'b1, a.man};
  assign b_sig = {1'b1, b.man};

  logic     [SigWidth+HalfWidth-1:0] s1_low_part;
  logic     [SigWidth+HalfWidth-1:0] s1_high_part;
  exp_sum_t                          s1_exp;
  logic                              s1_sign;
  logic                              s1_nan;
  logic                              s1_zero;
  logic                              s1_inf;

  always_ff @(posedge clk) begin
    s1_low_part  <= a_sig * b_sig[HalfWidth-1:0];
    s1_high_part <= a_sig * b_sig[SigWidth-1:HalfWidth];
    s1_exp       <= exp_sum_t'(a.exp) + exp_sum_t'(b.exp) - exp_sum_t'(VfBias);
    s1_sign      <= a.sign ^ b.sign;
    s1_nan       <= (a_special && a.man != '0) || (b_special && b.man != '0);
    s1_zero      <= a_zero || b_zero;
    s1_inf       <= a_special || b_special;
  end

  // ==========================================================================
  // Stage 2: product and normalization
  // ==========================================================================
  logic [ProdWidth-1:0] full_product;

  assign full_product = ProdWidth'(s1_low_part) + (ProdWidth'(s1_high_part) << HalfWidth);

  logic     [SigWidth-1:0] s2_sig;
  logic                    s2_round;
  logic                    s2_sticky;
  exp_sum_t                s2_exp;
  logic                    s2_sign;
  logic                    s2_nan;
  logic                    s2_zero;
  logic                    s2_inf;

  // The product of two significands lies in [2^46, 2^48), so at most one
  // normalizing shift is needed.
  always_ff @(posedge clk) begin
    if (full_product[ProdWidth-1]) begin
      s2_sig    <= full_product[ProdWidth-1-:SigWidth];
      s2_round  <= full_product[SigWidth-1];
      s2_sticky <= |full_product[SigWidth-2:0];
      s2_exp    <= s1_exp + exp_sum_t'(1);
    end else begin
      s2_sig    <= full_product[ProdWidth-2-:SigWidth];
      s2_round  <= full_product[SigWidth-2];
      s2_sticky <= |full_product[SigWidth-3:0];
      s2_exp    <= s1_exp;
    end
    s2_sign <= s1_sign;
    s2_nan  <= s1_nan;
    s2_zero <= s1_zero;
    s2_inf  <= s1_inf;
  end

  // ==========================================================================
  // Stage 3: rounding and range
  // ==========================================================================
  logic                  round_up;
  logic     [SigWidth:0] rounded;
  exp_sum_t              rounded_exp;
  cmx_vf_t               result;

  assign round_up    = s2_round && (s2_sticky || s2_sig[0]);
  assign rounded     = {1'b0, s2_sig} + (SigWidth + 1)'(round_up);
  assign rounded_exp = s2_exp + exp_sum_t'(rounded[SigWidth]);

  // NaN first, then zero, so that 0 x inf is a zero
  always_comb begin
    result = '{sign: s2_sign, exp: rounded_exp[VfExpWidth-1:0], man: rounded[VfManWidth-1:0]};
    if (s2_nan) begin
      result = VfNan;
    end else if (s2_zero) begin
      result = '{sign: s2_sign, exp: '0, man: '0};
    end else if (s2_inf || rounded_exp >= exp_sum_t'(2 ** VfExpWidth - 1)) begin
      result = '{sign: s2_sign, exp: '1, man: '0};
    end else if (rounded_exp <= 0) begin
      result = '{sign: s2_sign, exp: '0, man: '0};
    end
  end

  always_ff @(posedge clk) begin
    product <= result;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk) (a.exp == '1 && a.man != '0) |-> ##FpMulLatency product == VfNan)
  else $error("cmx_fp_mul: NaN operand did not give NaN");

  assert property (@(posedge clk)
      (a.exp == '0 && !(b.exp == '1 && b.man != '0)) |-> ##FpMulLatency product.exp == '0)
  else $error("cmx_fp_mul: zero operand did not give zero");
`endif

endmodule
