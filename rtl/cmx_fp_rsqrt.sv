// ============================================================================
// cmx_fp_rsqrt.sv : reciprocal square root of an internal float
// ============================================================================
module cmx_fp_rsqrt
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t v,
    output cmx_vf_t result
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned XWidth = SigWidth + 1;
  localparam int unsigned IndexWidth = 9;
  localparam int unsigned IndexBase = 128;
  localparam int unsigned SeedWidth = 17;
  localparam int unsigned SquareWidth = 2 * SeedWidth;
  localparam int unsigned H0SumWidth = 59;
  localparam int unsigned H0Width = H0SumWidth - 27;
  localparam int unsigned Y1ProdWidth = H0Width + SeedWidth;
  localparam int unsigned Y1Width = Y1ProdWidth - 17;
  localparam int unsigned F1ProdWidth = 2 * Y1Width;
  localparam int unsigned F1Width = F1ProdWidth - 30;
  localparam int unsigned H1SumWidth = 57;
  localparam int unsigned H1Width = H1SumWidth - 23;
  localparam int unsigned Y2ProdWidth = 65;
  localparam int unsigned Y2Width = Y2ProdWidth - 32;
  localparam int unsigned ExpCalcWidth = VfExpWidth + 2;

  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;
  typedef logic [2**IndexWidth-IndexBase-1:0][SeedWidth-1:0] seed_table_t;

  // TS[i] = round(2^17 / sqrt((i + 0.5) / 128)) = round(sqrt(2^42 / (2 i + 1)))
  // is the y with (2 y - 1)^2 (2 i + 1) <= 2^44 < (2 y + 1)^2 (2 i + 1),
  // found by bisection at elaboration
  function automatic seed_table_t rsqrt_seed_table();
    longint unsigned odd;
    longint unsigned low;
    longint unsigned high;
    longint unsigned middle;
    for (int index = IndexBase; index < 2 ** IndexWidth; index++) begin
      odd  = 64'(2 * index + 1);
      low  = 64'd1 << 15;
      high = 64'd1 << 18;
      while (high - low > 1) begin
        middle = (low + high) / 2;
        if ((2 * middle - 1) * (2 * middle - 1) * odd <= (64'd1 << 44)) begin
          low = middle;
        end else begin
          high = middle;
        end
      end
      rsqrt_seed_table[index-IndexBase] = SeedWidth'(low);
    end
  endfunction

  localparam seed_table_t SeedTable = rsqrt_seed_table();

  // ==========================================================================
  // Stage 1: classes, scaled argument and seed
  // ==========================================================================
  // X = M for an even exponent e and 2 M for an odd one, and the result
  // exponent is -floor(e / 2), less one when Y2 is below 2^32.
  exp_calc_t                  unbiased;
  logic      [    XWidth-1:0] x;
  logic      [IndexWidth-1:0] index;

  assign unbiased = exp_calc_t'(v.exp) - exp_calc_t'(VfBias);
  assign x        = unbiased[0] ? {1'b1, v.man, 1'b0} : {1'b0, 1'b1, v.man};
  assign index    = x[XWidth-1-:IndexWidth];

  logic      [   XWidth-1:0] s1_x;
  logic      [SeedWidth-1:0] s1_seed;
  exp_calc_t                 s1_exp;
  logic                      s1_nan;
  logic                      s1_zero;
  logic                      s1_inf;

  always_ff @(posedge clk) begin
    s1_x    <= x;
    s1_seed <= SeedTable[index-IndexWidth'(IndexBase)];
    s1_exp  <= exp_calc_t'(VfBias) - (unbiased >>> 1);
    s1_nan  <= (v.exp == '1 && v.man != '0) || (v.sign && v.exp != '0);
    s1_zero <= v.exp == '0;
    s1_inf  <= v.exp == '1 && v.man == '0;
  end

  // Side data of stages 2 to 13, index 0 holding the stage 2 copy
  localparam int unsigned SideStages = 12;

  logic      [   XWidth-1:0] side_x   [SideStages];
  logic      [SeedWidth-1:0] side_seed[SideStages];
  exp_calc_t                 side_exp [SideStages];
  logic                      side_nan [SideStages];
  logic                      side_zero[SideStages];
  logic                      side_inf [SideStages];

  always_ff @(posedge clk) begin
    side_x[0]    <= s1_x;
    side_seed[0] <= s1_seed;
    side_exp[0]  <= s1_exp;
    side_nan[0]  <= s1_nan;
    side_zero[0] <= s1_zero;
    side_inf[0]  <= s1_inf;
    for (int stage = 1; stage < SideStages; stage++) begin
      side_x[stage]    <= side_x[stage-1];
      side_seed[stage] <= side_seed[stage-1];
      side_exp[stage]  <= side_exp[stage-1];
      side_nan[stage]  <= side_nan[stage-1];
      side_zero[stage] <= side_zero[stage-1];
      side_inf[stage]  <= side_inf[stage-1];
    end
  end

  // ==========================================================================
  // Stages 2 and 3: Y0^2
  // ==========================================================================
  logic [SquareWidth-1:0] seed_square;

  cmx_fp_imul #(
      .AWidth  (SeedWidth),
      .BWidth  (SeedWidth),
      .Slices  (2),
      .OutWidth(SquareWidth)
  ) u_seed_square (
      .clk   (clk),
      .a     (s1_seed),
      .b     (s1_seed),
      .addend('0),
      .result(seed_square)
  );

  // ==========================================================================
  // Stages 4 and 5: H0 = 3 x 2^30 - floor(X Y0^2 / 2^27)
  // ==========================================================================
  // The floor of the product is subtracted exactly by taking the floor of
  // 3 x 2^57 + 2^27 - 1 - X Y0^2, which needs a single carry chain.
  logic [H0Width-1:0] h0;

  cmx_fp_imul #(
      .AWidth  (SquareWidth),
      .BWidth  (XWidth),
      .Slices  (2),
      .OutWidth(H0SumWidth),
      .Drop    (27),
      .Subtract(1'b1)
  ) u_h0 (
      .clk   (clk),
      .a     (seed_square),
      .b     (side_x[1]),
      .addend((H0SumWidth'(3) << 57) + (H0SumWidth'(1) << 27) - H0SumWidth'(1)),
      .result(h0)
  );

  // ==========================================================================
  // Stages 6 and 7: Y1 = floor(Y0 H0 / 2^17)
  // ==========================================================================
  logic [Y1Width-1:0] y1;

  cmx_fp_imul #(
      .AWidth  (H0Width),
      .BWidth  (SeedWidth),
      .Slices  (2),
      .OutWidth(Y1ProdWidth),
      .Drop    (17)
  ) u_y1 (
      .clk   (clk),
      .a     (h0),
      .b     (side_seed[3]),
      .addend('0),
      .result(y1)
  );

  // ==========================================================================
  // Stages 8 and 9: F1 = floor(Y1^2 / 2^30)
  // ==========================================================================
  logic [F1Width-1:0] f1;

  cmx_fp_imul #(
      .AWidth  (Y1Width),
      .BWidth  (Y1Width),
      .Slices  (3),
      .OutWidth(F1ProdWidth),
      .Drop    (30)
  ) u_f1 (
      .clk   (clk),
      .a     (y1),
      .b     (y1),
      .addend('0),
      .result(f1)
  );

  logic [Y1Width-1:0] y1_q[4];

  always_ff @(posedge clk) begin
    y1_q[0] <= y1;
    for (int stage = 1; stage < 4; stage++) begin
      y1_q[stage] <= y1_q[stage-1];
    end
  end

  // ==========================================================================
  // Stages 10 and 11: H1 = 3 x 2^32 - floor(X F1 / 2^23)
  // ==========================================================================
  logic [H1Width-1:0] h1;

  cmx_fp_imul #(
      .AWidth  (F1Width),
      .BWidth  (XWidth),
      .Slices  (2),
      .OutWidth(H1SumWidth),
      .Drop    (23),
      .Subtract(1'b1)
  ) u_h1 (
      .clk   (clk),
      .a     (f1),
      .b     (side_x[7]),
      .addend((H1SumWidth'(3) << 55) + (H1SumWidth'(1) << 23) - H1SumWidth'(1)),
      .result(h1)
  );

  // ==========================================================================
  // Stages 12 and 13: Y2 = floor(Y1 H1 / 2^32)
  // ==========================================================================
  logic [Y2Width-1:0] y2;

  cmx_fp_imul #(
      .AWidth  (H1Width),
      .BWidth  (Y1Width),
      .Slices  (3),
      .OutWidth(Y2ProdWidth),
      .Drop    (32)
  ) u_y2 (
      .clk   (clk),
      .a     (h1),
      .b     (y1_q[3]),
      .addend('0),
      .result(y2)
  );

  // ==========================================================================
  // Stage 14: rounding
  // ==========================================================================
  cmx_vf_t root;

  cmx_fp_newton_round u_round (
      .y2     (y2),
      .top_exp(side_exp[SideStages-1]),
      .sign   (1'b0),
      .value  (root)
  );

  always_ff @(posedge clk) begin
    if (side_nan[SideStages-1]) begin
      result <= VfNan;
    end else if (side_zero[SideStages-1]) begin
      result <= VfInf;
    end else if (side_inf[SideStages-1]) begin
      result <= VfZero;
    end else begin
      result <= root;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk) (v.exp == '0) |-> ##FpRsqrtLatency result == VfInf)
  else $error("cmx_fp_rsqrt: zero did not give infinity");

  assert property (@(posedge clk)
      (v.exp != '0 && v.exp != '1) |-> ##(FpRsqrtLatency - 1) y2 <= 33'h1_0000_0000)
  else $error("cmx_fp_rsqrt: Y2 above 2^32");
`endif

endmodule
