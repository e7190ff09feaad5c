// ============================================================================
// cmx_fp_ceil.sv : least integer at or above an internal float
// ============================================================================
module cmx_fp_ceil
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t t,
    output cmx_vf_t result
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned ExpCalcWidth = VfExpWidth + 2;

  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;

  // ==========================================================================
  // Fraction mask
  // ==========================================================================
  exp_calc_t                  unbiased;
  logic      [VfManWidth-1:0] fraction_mask;
  logic      [  SigWidth-1:0] unit;
  logic                       has_fraction;
  logic      [  SigWidth-1:0] truncated;
  logic      [    SigWidth:0] raised;

  assign unbiased = exp_calc_t'(t.exp) - exp_calc_t'(VfBias);

  // Bits below the binary point, for exponents 0 to 22
  always_comb begin
    fraction_mask = '0;
    unit          = '0;
    if (unbiased >= 0 && unbiased < exp_calc_t'(VfManWidth)) begin
      fraction_mask = VfManWidth'({VfManWidth{1'b1}} >> unbiased[4:0]);
      unit          = SigWidth'(fraction_mask) + SigWidth'(1);
    end
  end

  assign has_fraction = (t.man & fraction_mask) != '0;
  assign truncated    = {1'b1, t.man & ~fraction_mask};
  assign raised       = {1'b0, truncated} + (SigWidth + 1)'(unit);

  // ==========================================================================
  // Result
  // ==========================================================================
  cmx_vf_t ceiling;

  always_comb begin
    ceiling = t;
    if (t.exp == '0) begin
      ceiling = VfZero;
    end else if (t.exp == '1) begin
      ceiling = t.man == '0 ? '{sign: t.sign, exp: '1, man: '0} : VfNan;
    end else if (unbiased >= exp_calc_t'(VfManWidth)) begin
      ceiling = t;
    end else if (unbiased < 0) begin
      ceiling = t.sign ? VfZero : VfOne;
    end else if (t.sign || !has_fraction) begin
      ceiling = '{sign: t.sign, exp: t.exp, man: truncated[VfManWidth-1:0]};
    end else if (raised[SigWidth]) begin
      ceiling = '{sign: 1'b0, exp: t.exp + VfExpWidth'(1), man: '0};
    end else begin
      ceiling = '{sign: 1'b0, exp: t.exp, man: raised[VfManWidth-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    result <= ceiling;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk) (t.exp == '0) |-> ##FpCeilLatency result == VfZero)
  else $error("cmx_fp_ceil: zero did not give +0");
`endif

endmodule
