# ============================================================================
# row56.sby : cmx_vec_params reset value of beta_phase_q, miter
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cmx_pkg.sv cmx_vec_pkg.sv cmx_ram_1p.sv fakeram7_256x256.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
flatten
opt_merge -share_all
opt -fast

[files]
cmx_pkg.sv gold/rtl/cmx_pkg.sv
cmx_vec_pkg.sv gold/rtl/cmx_vec_pkg.sv
cmx_ram_1p.sv gold/rtl/cmx_ram_1p.sv
fakeram7_256x256.sv gold/rtl/fakeram7_256x256.sv
gold.sv gold/rtl/cmx_vec_params.sv
gate.sv gate/rtl/cmx_vec_params.sv

[file miter.sv]
module miter
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input cmx_vec_desc_t              cmd,
    input logic                       cmd_start,
    input logic                       param_valid,
    input logic [VecBeatIdxWidth-1:0] param_word,
    input logic [       BeatBits-1:0] param_data,
    input logic                       param_err,
    input logic                       gamma_rd_en,
    input logic [                1:0] gamma_rd_word,
    input logic                       beta_rd_en,
    input logic [                1:0] beta_rd_word
);

  // Four words per buffer, so that the RAMs are flops and hold their last
  // read. The macro model returns X outside a read.
  localparam cmx_vec_cfg_t Cfg = '{
      lanes: 16,
      spad_beats: 65536,
      ring_entries: 64,
      rd_outstanding: 32,
      rsp_depth: 32,
      stats_slots: 64,
      out_depth: 32,
      param_channels: 64
  };
  localparam int unsigned Words = Cfg.param_channels / VecLanes;

  typedef struct packed {
    logic                load_done;
    logic                load_err;
    logic [BeatBits-1:0] gamma_rd_data;
    logic [BeatBits-1:0] beta_rd_data;
  } result_t;

  result_t gold_out;
  result_t gate_out;

  // ==========================================================================
  // Gold and gate on shared inputs
  // ==========================================================================
  cmx_vec_params #(
      .Cfg(Cfg)
  ) u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cmd          (cmd),
      .cmd_start    (cmd_start),
      .param_valid  (param_valid),
      .param_word   (param_word),
      .param_data   (param_data),
      .param_err    (param_err),
      .load_done    (gold_out.load_done),
      .load_err     (gold_out.load_err),
      .gamma_rd_en  (gamma_rd_en),
      .gamma_rd_word(gamma_rd_word),
      .gamma_rd_data(gold_out.gamma_rd_data),
      .beta_rd_en   (beta_rd_en),
      .beta_rd_word (beta_rd_word),
      .beta_rd_data (gold_out.beta_rd_data)
  );

  gate_cmx_vec_params #(
      .Cfg(Cfg)
  ) u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cmd          (cmd),
      .cmd_start    (cmd_start),
      .param_valid  (param_valid),
      .param_word   (param_word),
      .param_data   (param_data),
      .param_err    (param_err),
      .load_done    (gate_out.load_done),
      .load_err     (gate_out.load_err),
      .gamma_rd_en  (gamma_rd_en),
      .gamma_rd_word(gamma_rd_word),
      .gamma_rd_data(gate_out.gamma_rd_data),
      .beta_rd_en   (beta_rd_en),
      .beta_rd_word (beta_rd_word),
      .beta_rd_data (gate_out.beta_rd_data)
  );

  // ==========================================================================
  // Input contract
  // ==========================================================================
  // Parameter beats belong to a load job, which is presented at cmd_start,
  // so none arrives before the first cmd_start after reset.
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else if (cmd_start) started_q <= 1'b1;
  end

  always_comb assume (!param_valid || started_q);

  // ==========================================================================
  // Start and check
  // ==========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  // Flops without a reset power up equal in both copies
  always_comb begin
    if (start_q) begin
      assume (!rst_n);
      assume (u_gold.gamma_rd_data == u_gate.gamma_rd_data);
      assume (u_gold.beta_rd_data == u_gate.beta_rd_data);
      assume (u_gold.gamma_ram_data == u_gate.gamma_ram_data);
      assume (u_gold.beta_ram_data == u_gate.beta_ram_data);
      for (int i = 0; i < Words; i++) begin
        assume (u_gold.u_gamma_ram.g_flops.mem[i] == u_gate.u_gamma_ram.g_flops.mem[i]);
        assume (u_gold.u_beta_ram.g_flops.mem[i] == u_gate.u_beta_ram.g_flops.mem[i]);
      end
    end
  end

  always_comb assert (gold_out == gate_out);

  // Inductive strengthening: beta_phase_q may differ only before the first
  // cmd_start, and every other flop is equal.
  always_comb begin
    assert (!started_q || u_gold.beta_phase_q == u_gate.beta_phase_q);
    assert (u_gold.word_q == u_gate.word_q);
    assert (u_gold.final_word_q == u_gate.final_word_q);
    assert (u_gold.load_beta_q == u_gate.load_beta_q);
    assert (u_gold.gamma_rd_data == u_gate.gamma_rd_data);
    assert (u_gold.beta_rd_data == u_gate.beta_rd_data);
    assert (u_gold.gamma_ram_data == u_gate.gamma_ram_data);
    assert (u_gold.beta_ram_data == u_gate.beta_ram_data);
    for (int i = 0; i < Words; i++) begin
      assert (u_gold.u_gamma_ram.g_flops.mem[i] == u_gate.u_gamma_ram.g_flops.mem[i]);
      assert (u_gold.u_beta_ram.g_flops.mem[i] == u_gate.u_beta_ram.g_flops.mem[i]);
    end
  end

endmodule
