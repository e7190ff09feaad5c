// ============================================================================
// cmx_fp_recip.sv : reciprocal of an internal float
// ============================================================================
module cmx_fp_recip
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t v,
    output cmx_vf_t result
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned IndexWidth = 8;
  localparam int unsigned SeedWidth = 17;
  localparam int unsigned E1Width = 42;
  localparam int unsigned Y1ProdWidth = E1Width + SeedWidth;
  localparam int unsigned Y1Width = Y1ProdWidth - 27;
  localparam int unsigned E2SumWidth = 55;
  localparam int unsigned E2Width = E2SumWidth - 22;
  localparam int unsigned Y2ProdWidth = 62;
  localparam int unsigned Y2Width = Y2ProdWidth - 29;
  localparam int unsigned ExpCalcWidth = VfExpWidth + 2;

  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;
  typedef logic [2**IndexWidth-1:0][SeedWidth-1:0] seed_table_t;

  // TR[i] = round(2^25 / (256 + i + 0.5)) = round(2^26 / (513 + 2 i)),
  // evaluated at elaboration only
  function automatic seed_table_t recip_seed_table();
    longint unsigned denominator;
    for (int index = 0; index < 2 ** IndexWidth; index++) begin
      denominator = 64'd513 + 64'(2 * index);
      recip_seed_table[index] = SeedWidth'(((64'd1 << 27) + denominator) / (2 * denominator));
    end
  endfunction

  localparam seed_table_t SeedTable = recip_seed_table();

  // ==========================================================================
  // Stage 1: classes and seed
  // ==========================================================================
  logic      [ SigWidth-1:0] s1_sig;
  logic      [SeedWidth-1:0] s1_seed;
  exp_calc_t                 s1_exp;
  logic                      s1_sign;
  logic                      s1_nan;
  logic                      s1_zero;
  logic                      s1_inf;

  // The result exponent is -e or -e - 1, biased 1022 - E or 1021 - E
  always_ff @(posedge clk) begin
    s1_sig  <= {1'b1, v.man};
    s1_seed <= SeedTable[v.man[VfManWidth-1-:IndexWidth]];
    s1_exp  <= exp_calc_t'(2 * VfBias) - exp_calc_t'(v.exp);
    s1_sign <= v.sign;
    s1_nan  <= v.exp == '1 && v.man != '0;
    s1_zero <= v.exp == '0;
    s1_inf  <= v.exp == '1 && v.man == '0;
  end

  // Side data of stages 2 to 9, index 0 holding the stage 2 copy
  localparam int unsigned SideStages = 8;

  logic      [ SigWidth-1:0] side_sig [SideStages];
  logic      [SeedWidth-1:0] side_seed[SideStages];
  exp_calc_t                 side_exp [SideStages];
  logic                      side_sign[SideStages];
  logic                      side_nan [SideStages];
  logic                      side_zero[SideStages];
  logic                      side_inf [SideStages];

  always_ff @(posedge clk) begin
    side_sig[0]  <= s1_sig;
    side_seed[0] <= s1_seed;
    side_exp[0]  <= s1_exp;
    side_sign[0] <= s1_sign;
    side_nan[0]  <= s1_nan;
    side_zero[0] <= s1_zero;
    side_inf[0]  <= s1_inf;
    for (int stage = 1; stage < SideStages; stage++) begin
      side_sig[stage]  <= side_sig[stage-1];
      side_seed[stage] <= side_seed[stage-1];
      side_exp[stage]  <= side_exp[stage-1];
      side_sign[stage] <= side_sign[stage-1];
      side_nan[stage]  <= side_nan[stage-1];
      side_zero[stage] <= side_zero[stage-1];
      side_inf[stage]  <= side_inf[stage-1];
    end
  end

  // ==========================================================================
  // Stages 2 and 3: E1 = 2^41 - M Y0
  // ==========================================================================
  logic [E1Width-1:0] e1;

  cmx_fp_imul #(
      .AWidth  (SigWidth),
      .BWidth  (SeedWidth),
      .Slices  (2),
      .OutWidth(E1Width),
      .Subtract(1'b1)
  ) u_e1 (
      .clk   (clk),
      .a     (s1_sig),
      .b     (s1_seed),
      .addend(E1Width'(1) << 41),
      .result(e1)
  );

  // ==========================================================================
  // Stages 4 and 5: Y1 = floor(Y0 E1 / 2^27)
  // ==========================================================================
  logic [Y1Width-1:0] y1;

  cmx_fp_imul #(
      .AWidth  (E1Width),
      .BWidth  (SeedWidth),
      .Slices  (2),
      .OutWidth(Y1ProdWidth),
      .Drop    (27)
  ) u_y1 (
      .clk   (clk),
      .a     (e1),
      .b     (side_seed[1]),
      .addend('0),
      .result(y1)
  );

  // ==========================================================================
  // Stages 6 and 7: E2 = floor((2^54 - M Y1) / 2^22)
  // ==========================================================================
  logic [E2Width-1:0] e2;

  cmx_fp_imul #(
      .AWidth  (Y1Width),
      .BWidth  (SigWidth),
      .Slices  (2),
      .OutWidth(E2SumWidth),
      .Drop    (22),
      .Subtract(1'b1)
  ) u_e2 (
      .clk   (clk),
      .a     (y1),
      .b     (side_sig[3]),
      .addend(E2SumWidth'(1) << 54),
      .result(e2)
  );

  logic [Y1Width-1:0] y1_q[2];

  always_ff @(posedge clk) begin
    y1_q[0] <= y1;
    y1_q[1] <= y1_q[0];
  end

  // ==========================================================================
  // Stages 8 and 9: Y2 = floor(Y1 E2 / 2^29)
  // ==========================================================================
  logic [Y2Width-1:0] y2;

  cmx_fp_imul #(
      .AWidth  (Y1Width),
      .BWidth  (E2Width),
      .Slices  (3),
      .OutWidth(Y2ProdWidth),
      .Drop    (29)
  ) u_y2 (
      .clk   (clk),
      .a     (y1_q[1]),
      .b     (e2),
      .addend('0),
      .result(y2)
  );

  // ==========================================================================
  // Stage 10: rounding and range
  // ==========================================================================
  cmx_vf_t quotient;

  cmx_fp_newton_round u_round (
      .y2     (y2),
      .top_exp(side_exp[SideStages-1]),
      .sign   (side_sign[SideStages-1]),
      .value  (quotient)
  );

  always_ff @(posedge clk) begin
    if (side_nan[SideStages-1]) begin
      result <= VfNan;
    end else if (side_zero[SideStages-1]) begin
      result <= '{sign: side_sign[SideStages-1], exp: '1, man: '0};
    end else if (side_inf[SideStages-1]) begin
      result <= '{sign: side_sign[SideStages-1], exp: '0, man: '0};
    end else begin
      result <= quotient;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk)
      (v.exp == '0) |-> ##FpRecipLatency (result.exp == '1 && result.man == '0))
  else $error("cmx_fp_recip: zero did not give infinity");

  assert property (@(posedge clk)
      (v.exp != '0 && v.exp != '1) |-> ##(FpRecipLatency - 1) y2 <= 33'h1_0000_0000)
  else $error("cmx_fp_recip: Y2 above 2^32");
`endif

endmodule
