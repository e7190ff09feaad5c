// ============================================================================
// cmx_fp_to_fixed.sv : internal float to accumulator term
// ============================================================================
module cmx_fp_to_fixed
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic               clk,
    input  cmx_vf_t            v,
    input  logic signed [11:0] scale,
    output logic signed [41:0] term
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned TermWidth = 42;
  localparam int unsigned LeftMax = SumFrac - VfManWidth;
  localparam int unsigned MagWidth = SigWidth + LeftMax;
  localparam int unsigned ShiftWidth = $clog2(MagWidth) + 1;
  localparam int unsigned ShiftCalcWidth = 14;

  typedef logic signed [ShiftCalcWidth-1:0] shift_calc_t;

  // ==========================================================================
  // Stage 1: magnitude
  // ==========================================================================
  // |v| 2^(40 - scale) is the significand shifted left by e + 17 - scale.
  // The caller keeps |v| below 2^(scale + 1), so the shift is at most 17, and
  // a SOFTMAX weight of exactly one at its own scale gives 2^40. The
  // significand is placed 17 bits up and shifted right by the rest.
  shift_calc_t                  right_full;
  logic        [ShiftWidth-1:0] right;
  logic        [  MagWidth-1:0] magnitude;

  assign right_full = shift_calc_t'(scale) - shift_calc_t'(v.exp) + shift_calc_t'(VfBias);

  always_comb begin
    right = right_full[ShiftWidth-1:0];
    if (right_full > shift_calc_t'(MagWidth)) begin
      right = ShiftWidth'(MagWidth);
    end else if (right_full < 0) begin
      right = '0;
    end
  end

  assign magnitude = {1'b1, v.man, LeftMax'(0)} >> right;

  logic [MagWidth-1:0] s1_magnitude;
  logic                s1_sign;

  always_ff @(posedge clk) begin
    s1_magnitude <= v.exp == '0 ? '0 : magnitude;
    s1_sign      <= v.sign;
  end

  // ==========================================================================
  // Stage 2: sign
  // ==========================================================================
  always_ff @(posedge clk) begin
    term <= s1_sign ? -TermWidth'(s1_magnitude) : TermWidth'(s1_magnitude);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk) (v.exp == '0) |-> ##FpToFixedLatency term == '0)
  else $error("cmx_fp_to_fixed: zero gave a nonzero term");
`endif

endmodule
