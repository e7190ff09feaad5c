// ============================================================================
// cmx_vec_out_lane.sv : output arithmetic of one lane
// ============================================================================
module cmx_vec_out_lane
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg = CmxVecCfgDefault
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic    [ 3:0] opcode,
    input  cmx_vf_t        x,
    input  logic           force_zero,
    input  logic           force_nan,
    input  cmx_vf_t        scale,
    input  cmx_vf_t        offset,
    input  cmx_vf_t        factor,
    input  logic    [15:0] gamma,
    input  logic    [15:0] beta,
    output cmx_vf_t        result
);

  localparam int unsigned ForceDelay = OutLaneLatency - 1;
  localparam cmx_vf_t VfNegZero = '{sign: 1'b1, exp: '0, man: '0};

  // ==========================================================================
  // Operation
  // ==========================================================================
  // Each lane keeps its own copy of the operation, so no select fans out
  // from one flop to every lane.
  logic softmax_q;
  logic norm_q;
  logic layernorm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      softmax_q   <= 1'b0;
      norm_q      <= 1'b0;
      layernorm_q <= 1'b0;
    end else begin
      softmax_q   <= (opcode == VOP_SOFTMAX);
      norm_q      <= (opcode == VOP_LAYERNORM) || (opcode == VOP_RMSNORM);
      layernorm_q <= (opcode == VOP_LAYERNORM);
    end
  end

  // ==========================================================================
  // Arithmetic chain
  // ==========================================================================
  // SOFTMAX runs x c, t - K, exp2 and the product with 1/S. The norms pass
  // x through the first multiply (by one) and the first add (of -0 for
  // RMSNORM), skip exp2 and then multiply by r and gamma, LAYERNORM adding
  // beta last. Multiply by one and add of -0 are exact for every operand, so
  // one fixed-latency chain serves all three operations.
  cmx_vf_t scaled;
  cmx_vf_t shifted;
  cmx_vf_t power;
  cmx_vf_t factor_input;
  cmx_vf_t normalized;
  cmx_vf_t gamma_value;
  cmx_vf_t beta_value;
  cmx_vf_t weighted;
  cmx_vf_t biased;
  cmx_vf_t shifted_delay[FpExp2Latency];

  cmx_fp_mul u_scale_mul (
      .clk    (clk),
      .a      (x),
      .b      (scale),
      .product(scaled)
  );

  cmx_fp_add u_offset_add (
      .clk(clk),
      .a  (scaled),
      .b  (offset),
      .sum(shifted)
  );

  cmx_fp_exp2 u_exp2 (
      .clk   (clk),
      .d     (shifted),
      .result(power)
  );

  // Norm values wait out the exp2 latency
  always_ff @(posedge clk) begin
    shifted_delay[0] <= shifted;
    for (int i = 1; i < FpExp2Latency; i++) shifted_delay[i] <= shifted_delay[i-1];
  end

  assign factor_input = softmax_q ? power : shifted_delay[FpExp2Latency-1];

  cmx_fp_mul u_factor_mul (
      .clk    (clk),
      .a      (factor_input),
      .b      (factor),
      .product(normalized)
  );

  // ==========================================================================
  // Gamma and beta
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  logic gamma_nan;
  logic gamma_inf;
  logic gamma_subnormal;
  logic beta_nan;
  logic beta_inf;
  logic beta_subnormal;
  // verilator lint_on UNUSEDSIGNAL

  cmx_fp_decode u_gamma_decode (
      .clk            (clk),
      .fmt            (VFMT_BF16),
      .raw            ({16'h0000, gamma}),
      .flush_subnormal(1'b1),
      .value          (gamma_value),
      .is_nan         (gamma_nan),
      .is_inf         (gamma_inf),
      .is_subnormal   (gamma_subnormal)
  );

  cmx_fp_decode u_beta_decode (
      .clk            (clk),
      .fmt            (VFMT_BF16),
      .raw            ({16'h0000, beta}),
      .flush_subnormal(1'b1),
      .value          (beta_value),
      .is_nan         (beta_nan),
      .is_inf         (beta_inf),
      .is_subnormal   (beta_subnormal)
  );

  cmx_fp_mul u_gamma_mul (
      .clk    (clk),
      .a      (normalized),
      .b      (norm_q ? gamma_value : VfOne),
      .product(weighted)
  );

  cmx_fp_add u_beta_add (
      .clk(clk),
      .a  (weighted),
      .b  (layernorm_q ? beta_value : VfNegZero),
      .sum(biased)
  );

  // ==========================================================================
  // Result
  // ==========================================================================
  logic force_zero_delay[ForceDelay];
  logic force_nan_delay [ForceDelay];

  always_ff @(posedge clk) begin
    force_zero_delay[0] <= force_zero;
    force_nan_delay[0]  <= force_nan;
    for (int i = 1; i < ForceDelay; i++) begin
      force_zero_delay[i] <= force_zero_delay[i-1];
      force_nan_delay[i]  <= force_nan_delay[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (force_nan_delay[ForceDelay-1]) result <= VfNan;
    else if (force_zero_delay[ForceDelay-1]) result <= VfZero;
    else result <= biased;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (Cfg.lanes == VecLanes)
    else $fatal(1, "cmx_vec_out_lane: the lane count is fixed at %0d", VecLanes);

  initial
    assert (OutLaneLatency == FpMulLatency + FpAddLatency + FpExp2Latency + 2 * FpMulLatency +
        FpAddLatency + 1)
    else $fatal(1, "cmx_vec_out_lane: stage constants disagree with the unit latencies");

  assert property (@(posedge clk) disable iff (!rst_n) !(force_zero && force_nan))
  else $error("cmx_vec_out_lane: element forced to zero and NaN");
`endif

endmodule
