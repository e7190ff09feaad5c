# ============================================================================
# row63.sby : cmx_vec_out_lane reset value of softmax_q, miter from reset
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS cmx_pkg.sv cmx_vec_pkg.sv cmx_fp_imul.sv cmx_fp_mul.sv cmx_fp_add.sv cmx_fp_exp2.sv cmx_fp_decode.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
memory_map -rom-only
flatten
opt_merge -share_all
opt -fast

[files]
cmx_pkg.sv gold/rtl/cmx_pkg.sv
cmx_vec_pkg.sv gold/rtl/cmx_vec_pkg.sv
cmx_fp_imul.sv gold/rtl/cmx_fp_imul.sv
cmx_fp_mul.sv gold/rtl/cmx_fp_mul.sv
cmx_fp_add.sv gold/rtl/cmx_fp_add.sv
cmx_fp_exp2.sv gold/rtl/cmx_fp_exp2.sv
cmx_fp_decode.sv gold/rtl/cmx_fp_decode.sv
gold.sv gold/rtl/cmx_vec_out_lane.sv
gate.sv gate/rtl/cmx_vec_out_lane.sv

[file miter.sv]
module miter
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic   [ 3:0] opcode,
    input cmx_vf_t       x,
    input logic          x_valid,
    input logic          force_zero,
    input logic          force_nan,
    input cmx_vf_t       scale,
    input cmx_vf_t       offset,
    input cmx_vf_t       factor,
    input logic   [15:0] gamma,
    input logic   [15:0] beta
);

  cmx_vf_t gold_result;
  cmx_vf_t gate_result;

  // ==========================================================================
  // Gold and gate on shared inputs
  // ==========================================================================
  cmx_vec_out_lane u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .opcode    (opcode),
      .x         (x),
      .force_zero(force_zero),
      .force_nan (force_nan),
      .scale     (scale),
      .offset    (offset),
      .factor    (factor),
      .gamma     (gamma),
      .beta      (beta),
      .result    (gold_result)
  );

  gate_cmx_vec_out_lane u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .opcode    (opcode),
      .x         (x),
      .force_zero(force_zero),
      .force_nan (force_nan),
      .scale     (scale),
      .offset    (offset),
      .factor    (factor),
      .gamma     (gamma),
      .beta      (beta),
      .result    (gate_result)
  );

  // ==========================================================================
  // Element track
  // ==========================================================================
  // The track follows x through the lane and is reset like the slice track
  // of cmx_vec_out, which drops every element in flight at a reset.
  logic [OutLaneLatency:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[OutLaneLatency-1:1], x_valid};
  end

  // ==========================================================================
  // Flops of both copies
  // ==========================================================================
  localparam int unsigned SideStages = 8;
  localparam int unsigned Slices = 2;
  localparam int unsigned ForceDelay = OutLaneLatency - 1;

  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  // Flops ahead of the exp2 select, which the mutation cannot reach, are
  // equal at power-up and in every cycle.
`define SAME(name) \
  begin \
    if (start_q) assume (u_gold.name == u_gate.name); \
    assert (u_gold.name == u_gate.name); \
  end

  always_comb begin
    `SAME(norm_q)
    `SAME(layernorm_q)
    `SAME(u_scale_mul.s1_exp)
    `SAME(u_scale_mul.s1_high_part)
    `SAME(u_scale_mul.s1_low_part)
    `SAME(u_scale_mul.s1_sign)
    `SAME(u_scale_mul.s1_nan)
    `SAME(u_scale_mul.s1_zero)
    `SAME(u_scale_mul.s1_inf)
    `SAME(u_scale_mul.s2_exp)
    `SAME(u_scale_mul.s2_sig)
    `SAME(u_scale_mul.s2_round)
    `SAME(u_scale_mul.s2_sticky)
    `SAME(u_scale_mul.s2_sign)
    `SAME(u_scale_mul.s2_nan)
    `SAME(u_scale_mul.s2_zero)
    `SAME(u_scale_mul.s2_inf)
    `SAME(u_scale_mul.product)
    `SAME(u_offset_add.s1_sign)
    `SAME(u_offset_add.s1_exp)
    `SAME(u_offset_add.s1_large_sig)
    `SAME(u_offset_add.s1_small_sig)
    `SAME(u_offset_add.s1_shift)
    `SAME(u_offset_add.s1_subtract)
    `SAME(u_offset_add.s1_zero_sign)
    `SAME(u_offset_add.s1_nan)
    `SAME(u_offset_add.s1_inf)
    `SAME(u_offset_add.s1_inf_sign)
    `SAME(u_offset_add.s2_sum)
    `SAME(u_offset_add.s2_sign)
    `SAME(u_offset_add.s2_exp)
    `SAME(u_offset_add.s2_zero_sign)
    `SAME(u_offset_add.s2_nan)
    `SAME(u_offset_add.s2_inf)
    `SAME(u_offset_add.s2_inf_sign)
    `SAME(u_offset_add.s3_sig)
    `SAME(u_offset_add.s3_round)
    `SAME(u_offset_add.s3_sticky)
    `SAME(u_offset_add.s3_sign)
    `SAME(u_offset_add.s3_exp)
    `SAME(u_offset_add.s3_exact_zero)
    `SAME(u_offset_add.s3_zero_sign)
    `SAME(u_offset_add.s3_nan)
    `SAME(u_offset_add.s3_inf)
    `SAME(u_offset_add.s3_inf_sign)
    `SAME(u_offset_add.sum)
    `SAME(u_exp2.s1_int)
    `SAME(u_exp2.s1_index)
    `SAME(u_exp2.s1_rem)
    `SAME(u_exp2.s1_nan)
    `SAME(u_exp2.s1_huge)
    `SAME(u_exp2.s1_tiny)
    `SAME(u_exp2.result)
    `SAME(u_exp2.u_c2_q3.s1_addend)
    `SAME(u_exp2.u_c2_q3.result)
    `SAME(u_exp2.u_c1_q2.s1_addend)
    `SAME(u_exp2.u_c1_q2.result)
    `SAME(u_exp2.u_q1.s1_addend)
    `SAME(u_exp2.u_q1.result)
    `SAME(u_exp2.u_z.s1_addend)
    `SAME(u_exp2.u_z.result)
    `SAME(u_gamma_decode.value)
    `SAME(u_gamma_decode.is_nan)
    `SAME(u_gamma_decode.is_inf)
    `SAME(u_gamma_decode.is_subnormal)
    `SAME(u_beta_decode.value)
    `SAME(u_beta_decode.is_nan)
    `SAME(u_beta_decode.is_inf)
    `SAME(u_beta_decode.is_subnormal)
    for (int i = 0; i < SideStages; i++) begin
      `SAME(u_exp2.side_int[i])
      `SAME(u_exp2.side_table[i])
      `SAME(u_exp2.side_rem[i])
      `SAME(u_exp2.side_nan[i])
      `SAME(u_exp2.side_huge[i])
      `SAME(u_exp2.side_tiny[i])
    end
    for (int i = 0; i < Slices; i++) begin
      `SAME(u_exp2.u_c2_q3.s1_part[i])
      `SAME(u_exp2.u_c1_q2.s1_part[i])
      `SAME(u_exp2.u_q1.s1_part[i])
      `SAME(u_exp2.u_z.s1_part[i])
    end
    for (int i = 0; i < FpExp2Latency; i++) `SAME(shifted_delay[i])
    for (int i = 0; i < ForceDelay; i++) begin
      `SAME(force_zero_delay[i])
      `SAME(force_nan_delay[i])
    end
  end

  // Each flop after the select is equal while its stage holds an element
`define SAME_AT(stage, name) \
  if (valid_q[stage]) assert (u_gold.name == u_gate.name);

  always_comb begin
    `SAME_AT(OutFactorStage + 1, u_factor_mul.s1_exp)
    `SAME_AT(OutFactorStage + 1, u_factor_mul.s1_high_part)
    `SAME_AT(OutFactorStage + 1, u_factor_mul.s1_low_part)
    `SAME_AT(OutFactorStage + 1, u_factor_mul.s1_sign)
    `SAME_AT(OutFactorStage + 1, u_factor_mul.s1_nan)
    `SAME_AT(OutFactorStage + 1, u_factor_mul.s1_zero)
    `SAME_AT(OutFactorStage + 1, u_factor_mul.s1_inf)
    `SAME_AT(OutFactorStage + 2, u_factor_mul.s2_exp)
    `SAME_AT(OutFactorStage + 2, u_factor_mul.s2_sig)
    `SAME_AT(OutFactorStage + 2, u_factor_mul.s2_round)
    `SAME_AT(OutFactorStage + 2, u_factor_mul.s2_sticky)
    `SAME_AT(OutFactorStage + 2, u_factor_mul.s2_sign)
    `SAME_AT(OutFactorStage + 2, u_factor_mul.s2_nan)
    `SAME_AT(OutFactorStage + 2, u_factor_mul.s2_zero)
    `SAME_AT(OutFactorStage + 2, u_factor_mul.s2_inf)
    `SAME_AT(OutGammaStage, u_factor_mul.product)
    `SAME_AT(OutGammaStage + 1, u_gamma_mul.s1_exp)
    `SAME_AT(OutGammaStage + 1, u_gamma_mul.s1_high_part)
    `SAME_AT(OutGammaStage + 1, u_gamma_mul.s1_low_part)
    `SAME_AT(OutGammaStage + 1, u_gamma_mul.s1_sign)
    `SAME_AT(OutGammaStage + 1, u_gamma_mul.s1_nan)
    `SAME_AT(OutGammaStage + 1, u_gamma_mul.s1_zero)
    `SAME_AT(OutGammaStage + 1, u_gamma_mul.s1_inf)
    `SAME_AT(OutGammaStage + 2, u_gamma_mul.s2_exp)
    `SAME_AT(OutGammaStage + 2, u_gamma_mul.s2_sig)
    `SAME_AT(OutGammaStage + 2, u_gamma_mul.s2_round)
    `SAME_AT(OutGammaStage + 2, u_gamma_mul.s2_sticky)
    `SAME_AT(OutGammaStage + 2, u_gamma_mul.s2_sign)
    `SAME_AT(OutGammaStage + 2, u_gamma_mul.s2_nan)
    `SAME_AT(OutGammaStage + 2, u_gamma_mul.s2_zero)
    `SAME_AT(OutGammaStage + 2, u_gamma_mul.s2_inf)
    `SAME_AT(OutBetaStage, u_gamma_mul.product)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_sign)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_exp)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_large_sig)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_small_sig)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_shift)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_subtract)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_zero_sign)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_nan)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_inf)
    `SAME_AT(OutBetaStage + 1, u_beta_add.s1_inf_sign)
    `SAME_AT(OutBetaStage + 2, u_beta_add.s2_sum)
    `SAME_AT(OutBetaStage + 2, u_beta_add.s2_sign)
    `SAME_AT(OutBetaStage + 2, u_beta_add.s2_exp)
    `SAME_AT(OutBetaStage + 2, u_beta_add.s2_zero_sign)
    `SAME_AT(OutBetaStage + 2, u_beta_add.s2_nan)
    `SAME_AT(OutBetaStage + 2, u_beta_add.s2_inf)
    `SAME_AT(OutBetaStage + 2, u_beta_add.s2_inf_sign)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_sig)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_round)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_sticky)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_sign)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_exp)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_exact_zero)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_zero_sign)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_nan)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_inf)
    `SAME_AT(OutBetaStage + 3, u_beta_add.s3_inf_sign)
    `SAME_AT(OutBetaStage + 4, u_beta_add.sum)
    `SAME_AT(OutLaneLatency, result)
  end

  // ==========================================================================
  // Start and check
  // ==========================================================================
  always_comb begin
    if (start_q) assume (!rst_n);
  end

  always_comb begin
    if (valid_q[OutLaneLatency]) assert (gold_result == gate_result);
  end

  // Inductive strengthening: softmax_q may differ only while no element is
  // at the exp2 select
  always_comb begin
    if (valid_q[OutFactorStage]) assert (u_gold.softmax_q == u_gate.softmax_q);
  end

endmodule
