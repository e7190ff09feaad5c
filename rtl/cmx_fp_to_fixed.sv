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
  localparam int unsigned LeftMax = 16;  // SumFrac - VfManWidth - 1
  localparam int unsigned MagWidth = SigWidth + LeftMax;
  localparam int unsigned ShiftCalcWidth = 14;

  typedef logic signed [ShiftCalcWidth-1:0] shift_calc_t;

  // ==========================================================================
  // Stage 1: magnitude
  // ==========================================================================
  // |v| 2^(40 - scale) is the significand shifted left by e + 17 - scale,
  // which the caller keeps at 16 or below. The significand is placed 16 bits
  // up and shifted right by the rest.
  shift_calc_t                      right_full;
  logic        [$clog2(MagWidth):0] right;
  logic        [      MagWidth-1:0] magnitude;

  assign right_full = shift_calc_t'(scale) - shift_calc_t'(v.exp) +
                      shift_calc_t'(VfBias + LeftMax - (SumFrac - VfManWidth));
  assign right = right_full > shift_calc_t'(MagWidth) ? ($clog2(
      MagWidth
  ) + 1)'(MagWidth) : right_full < 0 ? '0 : right_full[$clog2(
      MagWidth
  ):0];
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
