# ============================================================================
# row64.sby : cmx_vec_stats_lane reset of flush_q, miter with cut units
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
gold.sv gold/rtl/cmx_vec_stats_lane.sv
gate.sv gate/rtl/cmx_vec_stats_lane.sv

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
module cmx_fp_ceil
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic    clk,
    input  cmx_vf_t t,
    output cmx_vf_t result
);
endmodule

(* blackbox *)
module cmx_fp_to_fixed
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input  logic               clk,
    input  cmx_vf_t            v,
    input  logic signed [11:0] scale,
    output logic signed [41:0] term
);
endmodule

[file miter.sv]
module miter
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          flush,
    input logic          softmax,
    input logic          layernorm,
    input cmx_vf_t       scale,
    input logic          in_valid,
    input logic          in_first,
    input logic          in_last,
    input logic    [1:0] in_cls,
    input cmx_vf_t       in_value,
    input cmx_vf_t       in_x0
);

  localparam int unsigned ScaleIntWidth = 32;

  // Array lengths inside the lane and its exp2 unit
  localparam int unsigned MaxStage = FpMulLatency + FpCeilLatency + FpToFixedLatency;
  localparam int unsigned TDelay = MaxStage + 1 - FpMulLatency;
  localparam int unsigned SmDelay = FpAddLatency + FpExp2Latency + FpToFixedLatency;
  localparam int unsigned NmDelay = FpToFixedLatency;

  typedef struct packed {
    logic                             kfin_valid;
    logic [1:0]                       kfin_took;
    logic [1:0][      VfWidth-1:0]    kfin_key;
    logic [1:0][ScaleIntWidth-1:0]    kfin_int;
    logic [1:0]                       kfin_exact;
    logic                             afin_valid;
    logic [1:0][ LaneSumWidth-1:0]    afin_sum;
  } result_t;

  result_t gold_out;
  result_t gate_out;

  // ==========================================================================
  // Gold and gate on shared inputs
  // ==========================================================================
  cmx_vec_stats_lane #(
      .ScaleIntWidth(ScaleIntWidth)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .softmax   (softmax),
      .layernorm (layernorm),
      .scale     (scale),
      .in_valid  (in_valid),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_cls    (in_cls),
      .in_value  (in_value),
      .in_x0     (in_x0),
      .kfin_valid(gold_out.kfin_valid),
      .kfin_took (gold_out.kfin_took),
      .kfin_key  (gold_out.kfin_key),
      .kfin_int  (gold_out.kfin_int),
      .kfin_exact(gold_out.kfin_exact),
      .afin_valid(gold_out.afin_valid),
      .afin_sum  (gold_out.afin_sum)
  );

  gate_cmx_vec_stats_lane #(
      .ScaleIntWidth(ScaleIntWidth)
  ) u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .softmax   (softmax),
      .layernorm (layernorm),
      .scale     (scale),
      .in_valid  (in_valid),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_cls    (in_cls),
      .in_value  (in_value),
      .in_x0     (in_x0),
      .kfin_valid(gate_out.kfin_valid),
      .kfin_took (gate_out.kfin_took),
      .kfin_key  (gate_out.kfin_key),
      .kfin_int  (gate_out.kfin_int),
      .kfin_exact(gate_out.kfin_exact),
      .afin_valid(gate_out.afin_valid),
      .afin_sum  (gate_out.afin_sum)
  );

  // ==========================================================================
  // Flops of both copies
  // ==========================================================================
  logic start_q = 1'b1;
  logic reset_q;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    reset_q <= !rst_n;
  end

  // Every flop but flush_q, equal at power-up and in every cycle
`define SAME(name) \
  begin \
    if (start_q) assume (u_gold.name == u_gate.name); \
    assert (u_gold.name == u_gate.name); \
  end

  always_comb begin
    `SAME(softmax_q)
    `SAME(layernorm_q)
    `SAME(scale_q)
    `SAME(ctl_valid_q)
    `SAME(ctl_first_q)
    `SAME(ctl_last_q)
    `SAME(ctl_num_q)
    `SAME(x_q)
    `SAME(x0_q)
    `SAME(ceil_exact_q)
    `SAME(run_empty_q)
    `SAME(run_key_q)
    `SAME(run_int_q)
    `SAME(run_exact_q)
    `SAME(sm_valid_q)
    `SAME(sm_last_q)
    `SAME(sm_term_q)
    `SAME(sm_start_q)
    `SAME(sm_took_q)
    `SAME(sm_key_q)
    `SAME(sm_int_q)
    `SAME(sm_exact_q)
    `SAME(sm_prev_key_q)
    `SAME(sm_prev_int_q)
    `SAME(sm_prev_exact_q)
    `SAME(sm_valid_pipe_q)
    `SAME(sm_last_pipe_q)
    `SAME(sm_term_pipe_q)
    `SAME(sm_start_pipe_q)
    `SAME(norm_empty_q)
    `SAME(nm_valid_q)
    `SAME(nm_last_q)
    `SAME(nm_term_q)
    `SAME(nm_start_q)
    `SAME(nm_took_q)
    `SAME(nm_d_q)
    `SAME(nm_sq_q)
    `SAME(nm_last_pipe_q)
    `SAME(nm_valid_line_q)
    `SAME(acc_valid_q)
    `SAME(acc_last_q)
    `SAME(acc_term_q)
    `SAME(acc_start_q)
    `SAME(kfin_valid)
    `SAME(afin_valid)
    `SAME(kfin_took)
    `SAME(kfin_key)
    `SAME(kfin_int)
    `SAME(kfin_exact)
    `SAME(afin_sum)
    for (int i = 0; i < FpToFixedLatency; i++) `SAME(ceil_key_q[i])
    for (int i = 0; i < TDelay; i++) `SAME(t_q[i])
    for (int i = 0; i < SmDelay; i++) `SAME(sm_rise_pipe_q[i])
    for (int i = 0; i < FpMulLatency; i++) `SAME(d_q[i])
    for (int i = 0; i < NmDelay; i++) begin
      `SAME(nm_term_pipe_q[i])
      `SAME(nm_start_pipe_q[i])
      `SAME(nm_rise_pipe_q[i][0])
      `SAME(nm_rise_pipe_q[i][1])
    end
    for (int c = 0; c < 2; c++) begin
      `SAME(norm_run_q[c])
      `SAME(nm_scale_q[c])
      `SAME(nm_prev_q[c])
      `SAME(acc_rise_q[c])
      `SAME(acc_add_q[c])
      `SAME(sum_q[c])
    end
  end

  // ==========================================================================
  // Unit contract
  // ==========================================================================
  // The arithmetic units are cut. Each is a pure pipeline, so its outputs in
  // the two copies agree when its inputs agreed one unit latency earlier.
  // The lines start set because the unit flops, which have no reset, power
  // up equal in both copies like every other flop here.
  logic [    FpMulLatency:1] mul_same_q   = '1;
  logic [    FpAddLatency:1] add_same_q   = '1;
  logic [   FpCeilLatency:1] ceil_same_q  = '1;
  logic [   FpExp2Latency:1] exp_same_q   = '1;
  logic [FpToFixedLatency:1] fix_a_same_q = '1;
  logic [FpToFixedLatency:1] fix_b_same_q = '1;

  always_ff @(posedge clk) begin
    mul_same_q <= {mul_same_q[FpMulLatency-1:1],
                   u_gold.mul_a == u_gate.mul_a && u_gold.mul_b == u_gate.mul_b};
    add_same_q <= {add_same_q[FpAddLatency-1:1],
                   u_gold.add_a == u_gate.add_a && u_gold.add_b == u_gate.add_b};
    ceil_same_q <= {u_gold.mul_out == u_gate.mul_out};
    exp_same_q <= {exp_same_q[FpExp2Latency-1:1], u_gold.add_out == u_gate.add_out};
    fix_a_same_q <= {fix_a_same_q[FpToFixedLatency-1:1],
                     u_gold.fix_a_value == u_gate.fix_a_value &&
                     u_gold.fix_a_scale == u_gate.fix_a_scale};
    fix_b_same_q <= {fix_b_same_q[FpToFixedLatency-1:1],
                     u_gold.fix_b_value == u_gate.fix_b_value &&
                     u_gold.fix_b_scale == u_gate.fix_b_scale};
  end

  always_comb begin
    if (mul_same_q[FpMulLatency]) assume (u_gold.mul_out == u_gate.mul_out);
    if (add_same_q[FpAddLatency]) assume (u_gold.add_out == u_gate.add_out);
    if (ceil_same_q[FpCeilLatency]) assume (u_gold.ceil_out == u_gate.ceil_out);
    if (exp_same_q[FpExp2Latency]) assume (u_gold.exp_out == u_gate.exp_out);
    if (fix_a_same_q[FpToFixedLatency]) assume (u_gold.fix_a_term == u_gate.fix_a_term);
    if (fix_b_same_q[FpToFixedLatency]) assume (u_gold.fix_b_term == u_gate.fix_b_term);
  end

  // Unit inputs agree in every cycle
  always_comb begin
    assert (mul_same_q == '1);
    assert (add_same_q == '1);
    assert (ceil_same_q == '1);
    assert (exp_same_q == '1);
    assert (fix_a_same_q == '1);
    assert (fix_b_same_q == '1);
  end

  // ==========================================================================
  // Start and input contract
  // ==========================================================================
  always_comb begin
    if (start_q) assume (!rst_n);
  end

  // The slice queue of cmx_vec_unpack is empty after reset, so no element
  // reaches the lane in the first cycle after reset.
  always_comb begin
    if (reset_q) assume (!in_valid);
  end

  // ==========================================================================
  // Check
  // ==========================================================================
  always_comb assert (gold_out == gate_out);

  // Inductive strengthening: flush_q may differ only in reset and in the
  // first cycle after it, while every valid flop is clear
  always_comb begin
    assert (u_gold.flush_q == u_gate.flush_q || ((reset_q || !rst_n) && u_gold.ctl_valid_q == '0 &&
            !u_gold.sm_valid_q && u_gold.sm_valid_pipe_q == '0 && !u_gold.nm_valid_q &&
            u_gold.nm_valid_line_q == '0 && !u_gold.acc_valid_q));
  end

endmodule
