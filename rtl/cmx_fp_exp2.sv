// ============================================================================
// cmx_fp_exp2.sv : power of two of an internal float
// ============================================================================
module cmx_fp_exp2
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t d,
    output cmx_vf_t result
);

  localparam int unsigned SigWidth = VfManWidth + 1;
  localparam int unsigned FixWidth = 41;  // floor(d 2^30), sign included
  localparam int unsigned FracWidth = 30;
  localparam int unsigned RemWidth = 24;
  localparam int unsigned IndexWidth = 6;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned IntWidth = FixWidth - FracWidth;
  localparam int unsigned TableWidth = 32;
  localparam int unsigned ZWidth = 64;
  localparam int unsigned ExpCalcWidth = VfExpWidth + 2;

  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;

  // Taylor coefficients ln 2, (ln 2)^2 / 2 and (ln 2)^3 / 6 times 2^32
  localparam int unsigned C1Width = 32;
  localparam int unsigned C2Width = 30;
  localparam int unsigned C3Width = 28;
  localparam logic [C1Width-1:0] C1 = 32'hB172_17F8;
  localparam logic [C2Width-1:0] C2 = 30'h3D7F_7BFF;
  localparam logic [C3Width-1:0] C3 = 28'hE35_846C;

  // Each coefficient enters as the addend of the multiply before it, so
  // floor((C3 R + C2 2^30) / 2^30) = C2 + Q3 needs no adder of its own.
  localparam int unsigned C2Q3SumWidth = C2Width + FracWidth + 1;
  localparam int unsigned C2Q3Width = C2Q3SumWidth - FracWidth;
  localparam int unsigned C1Q2SumWidth = C1Width + FracWidth + 1;
  localparam int unsigned C1Q2Width = C1Q2SumWidth - FracWidth;
  localparam int unsigned Q1ProdWidth = C1Q2Width + RemWidth;
  localparam int unsigned Q1Width = Q1ProdWidth - FracWidth;

  // round(2^(index / 64) 2^31)
  function automatic logic [TableWidth-1:0] exp2_table(input logic [IndexWidth-1:0] index);
    unique case (index)
      6'd0:  exp2_table = 32'h8000_0000;
      6'd1:  exp2_table = 32'h8164_D1F4;
      6'd2:  exp2_table = 32'h82CD_8699;
      6'd3:  exp2_table = 32'h843A_28C4;
      6'd4:  exp2_table = 32'h85AA_C368;
      6'd5:  exp2_table = 32'h871F_6197;
      6'd6:  exp2_table = 32'h8898_0E81;
      6'd7:  exp2_table = 32'h8A14_D575;
      6'd8:  exp2_table = 32'h8B95_C1E4;
      6'd9:  exp2_table = 32'h8D1A_DF5B;
      6'd10: exp2_table = 32'h8EA4_398B;
      6'd11: exp2_table = 32'h9031_DC43;
      6'd12: exp2_table = 32'h91C3_D374;
      6'd13: exp2_table = 32'h935A_2B2F;
      6'd14: exp2_table = 32'h94F4_EFA9;
      6'd15: exp2_table = 32'h9694_2D37;
      6'd16: exp2_table = 32'h9837_F052;
      6'd17: exp2_table = 32'h99E0_4593;
      6'd18: exp2_table = 32'h9B8D_39BA;
      6'd19: exp2_table = 32'h9D3E_D9A7;
      6'd20: exp2_table = 32'h9EF5_3261;
      6'd21: exp2_table = 32'hA0B0_5110;
      6'd22: exp2_table = 32'hA270_4303;
      6'd23: exp2_table = 32'hA435_15AE;
      6'd24: exp2_table = 32'hA5FE_D6AA;
      6'd25: exp2_table = 32'hA7CD_93B5;
      6'd26: exp2_table = 32'hA9A1_5AB5;
      6'd27: exp2_table = 32'hAB7A_39B6;
      6'd28: exp2_table = 32'hAD58_3EEA;
      6'd29: exp2_table = 32'hAF3B_78AD;
      6'd30: exp2_table = 32'hB123_F582;
      6'd31: exp2_table = 32'hB311_C413;
      6'd32: exp2_table = 32'hB504_F334;
      6'd33: exp2_table = 32'hB6FD_91E3;
      6'd34: exp2_table = 32'hB8FB_AF47;
      6'd35: exp2_table = 32'hBAFF_5AB2;
      6'd36: exp2_table = 32'hBD08_A39F;
      6'd37: exp2_table = 32'hBF17_99B6;
      6'd38: exp2_table = 32'hC12C_4CCA;
      6'd39: exp2_table = 32'hC346_CCDA;
      6'd40: exp2_table = 32'hC567_2A11;
      6'd41: exp2_table = 32'hC78D_74C9;
      6'd42: exp2_table = 32'hC9B9_BD86;
      6'd43: exp2_table = 32'hCBEC_14FF;
      6'd44: exp2_table = 32'hCE24_8C15;
      6'd45: exp2_table = 32'hD063_33DB;
      6'd46: exp2_table = 32'hD2A8_1D92;
      6'd47: exp2_table = 32'hD4F3_5AAC;
      6'd48: exp2_table = 32'hD744_FCCB;
      6'd49: exp2_table = 32'hD99D_15C2;
      6'd50: exp2_table = 32'hDBFB_B798;
      6'd51: exp2_table = 32'hDE60_F482;
      6'd52: exp2_table = 32'hE0CC_DEEC;
      6'd53: exp2_table = 32'hE33F_8973;
      6'd54: exp2_table = 32'hE5B9_06E7;
      6'd55: exp2_table = 32'hE839_6A50;
      6'd56: exp2_table = 32'hEAC0_C6E8;
      6'd57: exp2_table = 32'hED4F_301F;
      6'd58: exp2_table = 32'hEFE4_B99C;
      6'd59: exp2_table = 32'hF281_773C;
      6'd60: exp2_table = 32'hF525_7D15;
      6'd61: exp2_table = 32'hF7D0_DF73;
      6'd62: exp2_table = 32'hFA83_B2DB;
      6'd63: exp2_table = 32'hFD3E_0C0D;
    endcase
  endfunction

  // ==========================================================================
  // Stage 1: classes and fixed-point argument
  // ==========================================================================
  // Arguments from 512 up give infinity, those below -510 give zero, and
  // every other argument has an exponent of 8 or less, so floor(d 2^30) fits
  // in 41 bits.
  exp_calc_t                    unbiased;
  logic                         nan_arg;
  logic                         huge_arg;
  logic                         tiny_arg;
  logic signed [    SigWidth:0] signed_sig;
  logic signed [  FixWidth-1:0] placed;
  exp_calc_t                    shift_full;
  logic        [ShiftWidth-1:0] shift;
  logic signed [  FixWidth-1:0] fixed;

  assign unbiased = exp_calc_t'(d.exp) - exp_calc_t'(VfBias);
  assign nan_arg = d.exp == '1 && d.man != '0;
  assign huge_arg = !d.sign && (d.exp == '1 || unbiased >= exp_calc_t'(9));
  assign tiny_arg = d.sign && (d.exp == '1 || unbiased >= exp_calc_t'(9) ||
                           (unbiased == exp_calc_t'(8) && d.man > 23'h7F_0000));
  assign signed_sig = d.exp == '0 ? '0 : d.sign ? -$signed(
      {2'b01, d.man}
  ) : $signed(
      {2'b01, d.man}
  );
  assign placed = {signed_sig, (FixWidth - SigWidth - 1)'(0)};
  assign shift_full = exp_calc_t'(9) - unbiased;
  assign shift = shift_full > exp_calc_t'(FixWidth - 1) ? ShiftWidth'(FixWidth - 1) :
                 shift_full < 0 ? '0 : shift_full[ShiftWidth-1:0];
  assign fixed = placed >>> shift;

  logic signed [  IntWidth-1:0] s1_int;
  logic        [IndexWidth-1:0] s1_index;
  logic        [  RemWidth-1:0] s1_rem;
  logic                         s1_nan;
  logic                         s1_huge;
  logic                         s1_tiny;

  always_ff @(posedge clk) begin
    s1_int   <= fixed[FixWidth-1:FracWidth];
    s1_index <= fixed[FracWidth-1:RemWidth];
    s1_rem   <= fixed[RemWidth-1:0];
    s1_nan   <= nan_arg;
    s1_huge  <= huge_arg;
    s1_tiny  <= tiny_arg;
  end

  // ==========================================================================
  // Stages 2 and 3: C2 + Q3 = floor((C3 R + C2 2^30) / 2^30), and the table
  // ==========================================================================
  logic [C2Q3Width-1:0] c2_q3;

  cmx_fp_imul #(
      .AWidth  (C3Width),
      .BWidth  (RemWidth),
      .Slices  (2),
      .OutWidth(C2Q3SumWidth),
      .Drop    (FracWidth)
  ) u_c2_q3 (
      .clk   (clk),
      .a     (C3),
      .b     (s1_rem),
      .addend(C2Q3SumWidth'(C2) << FracWidth),
      .result(c2_q3)
  );

  // Side data of stages 2 to 9, index 0 holding the stage 2 copy
  localparam int unsigned SideStages = 8;

  logic signed [  IntWidth-1:0] side_int  [SideStages];
  logic        [TableWidth-1:0] side_table[SideStages];
  logic        [  RemWidth-1:0] side_rem  [SideStages];
  logic                         side_nan  [SideStages];
  logic                         side_huge [SideStages];
  logic                         side_tiny [SideStages];

  always_ff @(posedge clk) begin
    side_int[0]   <= s1_int;
    side_table[0] <= exp2_table(s1_index);
    side_rem[0]   <= s1_rem;
    side_nan[0]   <= s1_nan;
    side_huge[0]  <= s1_huge;
    side_tiny[0]  <= s1_tiny;
    for (int stage = 1; stage < SideStages; stage++) begin
      side_int[stage]   <= side_int[stage-1];
      side_table[stage] <= side_table[stage-1];
      side_rem[stage]   <= side_rem[stage-1];
      side_nan[stage]   <= side_nan[stage-1];
      side_huge[stage]  <= side_huge[stage-1];
      side_tiny[stage]  <= side_tiny[stage-1];
    end
  end

  // ==========================================================================
  // Stages 4 and 5: C1 + Q2 = floor(((C2 + Q3) R + C1 2^30) / 2^30)
  // ==========================================================================
  logic [C1Q2Width-1:0] c1_q2;

  cmx_fp_imul #(
      .AWidth  (C2Q3Width),
      .BWidth  (RemWidth),
      .Slices  (2),
      .OutWidth(C1Q2SumWidth),
      .Drop    (FracWidth)
  ) u_c1_q2 (
      .clk   (clk),
      .a     (c2_q3),
      .b     (side_rem[1]),
      .addend(C1Q2SumWidth'(C1) << FracWidth),
      .result(c1_q2)
  );

  // ==========================================================================
  // Stages 6 and 7: Q1 = floor((C1 + Q2) R / 2^30)
  // ==========================================================================
  logic [Q1Width-1:0] q1;

  cmx_fp_imul #(
      .AWidth  (C1Q2Width),
      .BWidth  (RemWidth),
      .Slices  (2),
      .OutWidth(Q1ProdWidth),
      .Drop    (FracWidth)
  ) u_q1 (
      .clk   (clk),
      .a     (c1_q2),
      .b     (side_rem[3]),
      .addend('0),
      .result(q1)
  );

  // ==========================================================================
  // Stages 8 and 9: Z = TE[i] (2^32 + Q1)
  // ==========================================================================
  logic [ZWidth-1:0] z;

  cmx_fp_imul #(
      .AWidth  (TableWidth),
      .BWidth  (Q1Width),
      .Slices  (2),
      .OutWidth(ZWidth)
  ) u_z (
      .clk   (clk),
      .a     (side_table[5]),
      .b     (q1),
      .addend({side_table[5], 32'd0}),
      .result(z)
  );

  // ==========================================================================
  // Stage 10: rounding and range
  // ==========================================================================
  logic                   round_up;
  logic      [SigWidth:0] rounded;
  exp_calc_t              rounded_exp;
  cmx_vf_t                power;

  assign round_up = z[ZWidth-SigWidth-1] && ((|z[ZWidth-SigWidth-2:0]) || z[ZWidth-SigWidth]);
  assign rounded = {1'b0, z[ZWidth-1-:SigWidth]} + (SigWidth + 1)'(round_up);
  assign rounded_exp = exp_calc_t'(side_int[SideStages-1]) + exp_calc_t'(VfBias) +
                       exp_calc_t'(rounded[SigWidth]);

  always_comb begin
    power = '{sign: 1'b0, exp: rounded_exp[VfExpWidth-1:0], man: rounded[VfManWidth-1:0]};
    if (side_nan[SideStages-1]) begin
      power = VfNan;
    end else if (side_huge[SideStages-1] || rounded_exp >= exp_calc_t'(2 ** VfExpWidth - 1)) begin
      power = VfInf;
    end else if (side_tiny[SideStages-1] || rounded_exp <= 0) begin
      power = VfZero;
    end
  end

  always_ff @(posedge clk) begin
    result <= power;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge clk) (d.exp == '0) |-> ##FpExp2Latency result == VfOne)
  else $error("cmx_fp_exp2: zero did not give one");

  assert property (@(posedge clk) 1'b1 |-> ##FpExp2Latency !result.sign)
  else $error("cmx_fp_exp2: negative result");
`endif

endmodule
