# ============================================================================
# row63.sby : cmx_vec_out_lane reset of softmax_q, miter with cut units
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS cmx_pkg.sv cmx_vec_pkg.sv unit_cut.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
flatten
opt_merge -share_all
cutpoint -blackbox
opt -fast

[files]
cmx_pkg.sv gold/rtl/cmx_pkg.sv
cmx_vec_pkg.sv gold/rtl/cmx_vec_pkg.sv
gold.sv gold/rtl/cmx_vec_out_lane.sv
gate.sv gate/rtl/cmx_vec_out_lane.sv

[file unit_cut.sv]
(* blackbox *)
module cmx_fp_mul
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t a,
    input  cmx_vf_t b,
    output cmx_vf_t product
);
endmodule

(* blackbox *)
module cmx_fp_add
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t a,
    input  cmx_vf_t b,
    output cmx_vf_t sum
);
endmodule

(* blackbox *)
module cmx_fp_exp2
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t d,
    output cmx_vf_t result
);
endmodule

(* blackbox *)
module cmx_fp_decode
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic           clk,
    input  logic    [ 1:0] fmt,
    input  logic    [31:0] raw,
    input  logic           flush_subnormal,
    output cmx_vf_t        value,
    output logic           is_nan,
    output logic           is_inf,
    output logic           is_subnormal
);
endmodule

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

  localparam int unsigned ForceDelay = OutLaneLatency - 1;

  // ==========================================================================
  // Unit contract
  // ==========================================================================
  // The arithmetic units are cut. Units with the same inputs in both copies
  // are merged into one before the cut. The three units after the exp2
  // select stay separate, and each is a pure pipeline, so its outputs in the
  // two copies agree when its inputs agreed one unit latency earlier. The
  // lines start clear because the unit flops have no reset.
  logic [FpMulLatency:1] factor_same_q = '0;
  logic [FpMulLatency:1] gamma_same_q  = '0;
  logic [FpAddLatency:1] beta_same_q   = '0;

  always_ff @(posedge clk) begin
    factor_same_q <= {factor_same_q[FpMulLatency-1:1], u_gold.factor_input == u_gate.factor_input};
    gamma_same_q  <= {gamma_same_q[FpMulLatency-1:1], u_gold.normalized == u_gate.normalized};
    beta_same_q   <= {beta_same_q[FpAddLatency-1:1], u_gold.weighted == u_gate.weighted};
  end

  always_comb begin
    if (factor_same_q[FpMulLatency]) assume (u_gold.normalized == u_gate.normalized);
    if (gamma_same_q[FpMulLatency]) assume (u_gold.weighted == u_gate.weighted);
    if (beta_same_q[FpAddLatency]) assume (u_gold.biased == u_gate.biased);
  end

  // ==========================================================================
  // Start and check
  // ==========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  always_comb begin
    if (start_q) assume (!rst_n);
  end

  always_comb begin
    if (valid_q[OutLaneLatency]) assert (gold_result == gate_result);
  end

  // ==========================================================================
  // Inductive strengthening
  // ==========================================================================
  // The delay lines power up equal and stay equal. softmax_q may differ
  // only while no element is at the exp2 select, and every unit after the
  // select saw equal inputs for the elements it holds.
  always_comb begin
    for (int i = 0; i < FpExp2Latency; i++) begin
      if (start_q) assume (u_gold.shifted_delay[i] == u_gate.shifted_delay[i]);
      assert (u_gold.shifted_delay[i] == u_gate.shifted_delay[i]);
    end
    for (int i = 0; i < ForceDelay; i++) begin
      if (start_q) assume (u_gold.force_zero_delay[i] == u_gate.force_zero_delay[i]);
      if (start_q) assume (u_gold.force_nan_delay[i] == u_gate.force_nan_delay[i]);
      assert (u_gold.force_zero_delay[i] == u_gate.force_zero_delay[i]);
      assert (u_gold.force_nan_delay[i] == u_gate.force_nan_delay[i]);
    end
    if (valid_q[OutFactorStage]) assert (u_gold.softmax_q == u_gate.softmax_q);
    for (int i = 1; i <= FpMulLatency; i++) begin
      if (valid_q[OutFactorStage+i]) assert (factor_same_q[i]);
      if (valid_q[OutGammaStage+i]) assert (gamma_same_q[i]);
    end
    for (int i = 1; i <= FpAddLatency; i++) begin
      if (valid_q[OutBetaStage+i]) assert (beta_same_q[i]);
    end
  end

endmodule
