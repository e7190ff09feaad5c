// ============================================================================
// cmx_vec_rowmath.sv : row statistics and the statistics FIFO
// ============================================================================
module cmx_vec_rowmath
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg = CmxVecCfgDefault
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           flush,
    // Only the opcode, the length and eps are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_vec_desc_t  cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           cmd_start,
    input  logic           sums_valid,
    // The row index and command flag of the sums are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_vec_sums_t  sums,
    // verilator lint_on UNUSEDSIGNAL
    output logic           ready_valid,
    output logic           ready_err,
    output logic           stats_valid,
    output cmx_vec_stats_t stats,
    input  logic           stats_pop
);

  // Stages counted from the input register
  localparam int unsigned MeanInStage = FpMulLatency;
  localparam int unsigned MeanStage = MeanInStage + FpAddLatency;
  localparam int unsigned SquareStage = MeanInStage + FpMulLatency;
  localparam int unsigned VarStage = SquareStage + FpAddLatency;
  localparam int unsigned EpsStage = VarStage + FpAddLatency;
  localparam int unsigned OutStage = EpsStage + FpRsqrtLatency;
  localparam int unsigned InvSumStage = FpRecipLatency;

  // 1/L is taken from the reciprocal once L has passed the conversion
  localparam int unsigned LenReadyCycles = FpFromFixedLatency + FpRecipLatency + 2;
  localparam logic signed [11:0] IntegerScale = 12'(SumFrac);

  localparam int unsigned SlotWidth = $clog2(Cfg.stats_slots + 1);

  // ==========================================================================
  // Command values
  // ==========================================================================
  logic                                   softmax;
  logic                                   rmsnorm;
  cmx_vf_t                                eps_value;
  cmx_vf_t                                len_value;
  cmx_vf_t                                recip_out;
  cmx_vf_t                                inv_len_q;
  logic    [$clog2(LenReadyCycles+1)-1:0] len_wait_q;

  // Decoder flags are not needed: validation admits only finite eps
  // verilator lint_off UNUSEDSIGNAL
  logic                                   eps_nan;
  logic                                   eps_inf;
  logic                                   eps_subnormal;
  // verilator lint_on UNUSEDSIGNAL

  assign softmax = cmd.opcode == VOP_SOFTMAX;
  assign rmsnorm = cmd.opcode == VOP_RMSNORM;

  cmx_fp_decode u_eps (
      .clk            (clk),
      .fmt            (VFMT_FP32),
      .raw            (cmd.eps),
      .flush_subnormal(1'b0),
      .value          (eps_value),
      .is_nan         (eps_nan),
      .is_inf         (eps_inf),
      .is_subnormal   (eps_subnormal)
  );

  cmx_fp_from_fixed u_len (
      .clk  (clk),
      .sum  (RowSumWidth'(cmd.len)),
      .scale(IntegerScale),
      .value(len_value)
  );

  // The norms hold L at the reciprocal for the whole command, so its output
  // settles to 1/L and is kept.
  always_ff @(posedge clk) begin
    if (!softmax) inv_len_q <= recip_out;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) len_wait_q <= '0;
    else if (flush || cmd_start) len_wait_q <= ($clog2(LenReadyCycles + 1))'(LenReadyCycles);
    else if (len_wait_q != '0) len_wait_q <= len_wait_q - 1'b1;
  end

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic    [OutStage:0] valid_q;
  logic    [OutStage:0] err_q;
  logic    [OutStage:0] nan_q;
  logic    [OutStage:0] empty_q;
  cmx_vf_t              s1_q;
  cmx_vf_t              s2_q;

  // A SOFTMAX row leaves at the reciprocal and is not carried further
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q                <= {valid_q[OutStage-1:0], sums_valid};
      valid_q[InvSumStage+1] <= valid_q[InvSumStage] && !softmax;
    end
  end

  always_ff @(posedge clk) begin
    err_q   <= {err_q[OutStage-1:0], sums.err};
    nan_q   <= {nan_q[OutStage-1:0], sums.nan_row};
    empty_q <= {empty_q[OutStage-1:0], sums.empty};
    s1_q    <= sums.s1;
    s2_q    <= sums.s2;
  end

  // ==========================================================================
  // Means
  // ==========================================================================
  // m1 = S1 / L and m2 = S2 / L. RMSNORM has S1 = +0, so m1 and q are +0 and
  // the variance step passes m2 through unchanged.
  cmx_vf_t m1;
  cmx_vf_t m2;

  cmx_fp_mul u_m1 (
      .clk    (clk),
      .a      (s1_q),
      .b      (inv_len_q),
      .product(m1)
  );

  cmx_fp_mul u_m2 (
      .clk    (clk),
      .a      (s2_q),
      .b      (inv_len_q),
      .product(m2)
  );

  // x0 and K wait for the means
  cmx_vf_t x0_q[MeanInStage+1];
  cmx_vf_t k_q [InvSumStage+1];

  always_ff @(posedge clk) begin
    x0_q[0] <= sums.x0;
    k_q[0]  <= sums.k;
    for (int s = 1; s <= MeanInStage; s++) x0_q[s] <= x0_q[s-1];
    for (int s = 1; s <= InvSumStage; s++) k_q[s] <= k_q[s-1];
  end

  // mean = x0 + m1 and q = m1^2
  cmx_vf_t mean;
  cmx_vf_t square;

  cmx_fp_add u_mean (
      .clk(clk),
      .a  (x0_q[MeanInStage]),
      .b  (m1),
      .sum(mean)
  );

  cmx_fp_mul u_square (
      .clk    (clk),
      .a      (m1),
      .b      (m1),
      .product(square)
  );

  // ==========================================================================
  // Variance and r
  // ==========================================================================
  localparam int unsigned M2Delay = SquareStage - MeanInStage;

  cmx_vf_t m2_q[M2Delay];
  cmx_vf_t variance;
  cmx_vf_t variance_clamped;
  cmx_vf_t biased;
  cmx_vf_t root;

  always_ff @(posedge clk) begin
    m2_q[0] <= m2;
    for (int s = 1; s < M2Delay; s++) m2_q[s] <= m2_q[s-1];
  end

  cmx_fp_add u_variance (
      .clk(clk),
      .a  (m2_q[M2Delay-1]),
      .b  ('{sign: !square.sign, exp: square.exp, man: square.man}),
      .sum(variance)
  );

  // A negative variance or -0 counts as +0
  assign variance_clamped = (variance.sign || variance.exp == '0) ? VfZero : variance;

  cmx_fp_add u_eps_add (
      .clk(clk),
      .a  (variance_clamped),
      .b  (eps_value),
      .sum(biased)
  );

  cmx_fp_rsqrt u_rsqrt (
      .clk   (clk),
      .v     (biased),
      .result(root)
  );

  // ==========================================================================
  // SOFTMAX 1/S and the norms' 1/L
  // ==========================================================================
  cmx_fp_recip u_recip (
      .clk   (clk),
      .v     (softmax ? s1_q : len_value),
      .result(recip_out)
  );

  // ==========================================================================
  // Row statistics
  // ==========================================================================
  // SOFTMAX rows need only the reciprocal and leave at its output. The
  // norms leave after the reciprocal square root. The opcode is fixed for a
  // command, so rows still leave in order.
  localparam int unsigned MeanLine = OutStage - MeanStage;

  cmx_vf_t        mean_q    [MeanLine];
  cmx_vec_stats_t row_stats;
  logic           push;

  always_ff @(posedge clk) begin
    mean_q[0] <= rmsnorm ? VfZero : mean;
    for (int s = 1; s < MeanLine; s++) mean_q[s] <= mean_q[s-1];
  end

  always_comb begin
    if (softmax) begin
      push = valid_q[InvSumStage];
      row_stats = '{
          err: err_q[InvSumStage],
          nan_row: nan_q[InvSumStage],
          empty: empty_q[InvSumStage],
          a: k_q[InvSumStage],
          b: recip_out
      };
    end else begin
      push = valid_q[OutStage];
      row_stats = '{
          err: err_q[OutStage],
          nan_row: nan_q[OutStage],
          empty: empty_q[OutStage],
          a: mean_q[MeanLine-1],
          b: root
      };
    end
  end

  // ==========================================================================
  // Statistics FIFO
  // ==========================================================================
  logic                 push_ready;
  logic                 fifo_empty;
  logic                 fifo_full;
  logic [SlotWidth-1:0] fifo_count;

  // Register-file macros: 64 rows of 71 bits pass the flop limit
  cmx_ram_fifo #(
      .data_t(cmx_vec_stats_t),
      .Depth (Cfg.stats_slots)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data (row_stats),
      .pop_valid (stats_valid),
      .pop_ready (stats_pop),
      .pop_data  (stats),
      .empty     (fifo_empty),
      .full      (fifo_full),
      .count     (fifo_count)
  );

  // One pulse a row, once its entry can be read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_valid <= 1'b0;
    else if (flush) ready_valid <= 1'b0;
    else ready_valid <= push;
  end

  always_ff @(posedge clk) begin
    if (push) ready_err <= row_stats.err;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (MeanStage < OutStage && InvSumStage <= OutStage && M2Delay >= 1)
    else $fatal(1, "cmx_vec_rowmath: arithmetic latencies do not fit the pipeline");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
  else $error("cmx_vec_rowmath: statistics FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) stats_pop |-> stats_valid)
  else $error("cmx_vec_rowmath: pop from an empty statistics FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) sums_valid && !softmax |-> len_wait_q == '0)
  else $error("cmx_vec_rowmath: row sums before 1/L is ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_full |-> !fifo_empty && fifo_count != '0)
  else $error("cmx_vec_rowmath: FIFO flags disagree");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !$isunknown(row_stats))
  else $error("cmx_vec_rowmath: unknown row statistics");
`endif

endmodule
