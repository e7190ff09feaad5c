// ============================================================================
// cmx_fp_newton_round.sv : rounding of a reciprocal iterate
// ============================================================================
module cmx_fp_newton_round
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic        [32:0] y2,
    input  logic signed [11:0] top_exp,
    input  logic               sign,
    output cmx_vf_t            value
);

  localparam int unsigned SigWidth = VfManWidth + 1;

  typedef logic signed [11:0] exp_calc_t;

  // top_exp is the biased exponent for an iterate at or above 2^32, which
  // holds 33 significant bits instead of 32
  logic      [SigWidth-1:0] sig;
  logic                     round_bit;
  logic                     sticky;
  exp_calc_t                exp_unrounded;
  logic                     round_up;
  logic      [  SigWidth:0] rounded;
  exp_calc_t                exp_rounded;

  always_comb begin
    if (y2[32]) begin
      sig           = y2[32:9];
      round_bit     = y2[8];
      sticky        = |y2[7:0];
      exp_unrounded = top_exp;
    end else begin
      sig           = y2[31:8];
      round_bit     = y2[7];
      sticky        = |y2[6:0];
      exp_unrounded = top_exp - exp_calc_t'(1);
    end
  end

  assign round_up    = round_bit && (sticky || sig[0]);
  assign rounded     = {1'b0, sig} + (SigWidth + 1)'(round_up);
  assign exp_rounded = exp_unrounded + exp_calc_t'(rounded[SigWidth]);

  always_comb begin
    value = '{sign: sign, exp: exp_rounded[VfExpWidth-1:0], man: rounded[VfManWidth-1:0]};
    if (exp_rounded <= 0) begin
      value = '{sign: sign, exp: '0, man: '0};
    end else if (exp_rounded >= exp_calc_t'(2 ** VfExpWidth - 1)) begin
      value = '{sign: sign, exp: '1, man: '0};
    end
  end

endmodule
