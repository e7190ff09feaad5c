# ============================================================================
# row31.sby : cmx_feed reset value of tile_poison, miter from reset
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cmx_pkg.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
flatten
opt_merge -share_all
opt -fast

[files]
cmx_pkg.sv gold/rtl/cmx_pkg.sv
gold.sv gold/rtl/cmx_feed.sv
gate.sv gate/rtl/cmx_feed.sv

[file miter.sv]
module miter
  import cmx_pkg::*;
#(
    parameter int unsigned Dim = CmxCfgDefault.dim
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                cmd_start,
    input cmx_desc_t           cmd,
    input logic                a_col_valid,
    input logic [Dim-1:0][7:0] a_col_data,
    input logic                a_col_first,
    input logic                a_col_last,
    input logic                a_col_poison,
    input logic                b_row_valid,
    input logic [Dim-1:0][7:0] b_row_data,
    input logic                b_row_err,
    input logic                drain_free
);

  typedef struct packed {
    logic                           a_col_ready;
    logic                           b_row_ready;
    logic [Dim-1:0][7:0]            wf_a;
    logic [Dim-1:0][7:0]            wf_b;
    cmx_wf_flags_t [Dim-1:0]        wf_flags;
    logic                           wf_launch;
  } result_t;

  result_t gold_out;
  result_t gate_out;

  // ==========================================================================
  // Gold and gate on shared inputs
  // ==========================================================================
  cmx_feed u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cmd_start   (cmd_start),
      .cmd         (cmd),
      .a_col_valid (a_col_valid),
      .a_col_ready (gold_out.a_col_ready),
      .a_col_data  (a_col_data),
      .a_col_first (a_col_first),
      .a_col_last  (a_col_last),
      .a_col_poison(a_col_poison),
      .b_row_valid (b_row_valid),
      .b_row_ready (gold_out.b_row_ready),
      .b_row_data  (b_row_data),
      .b_row_err   (b_row_err),
      .wf_a        (gold_out.wf_a),
      .wf_b        (gold_out.wf_b),
      .wf_flags    (gold_out.wf_flags),
      .drain_free  (drain_free),
      .wf_launch   (gold_out.wf_launch)
  );

  gate_cmx_feed u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cmd_start   (cmd_start),
      .cmd         (cmd),
      .a_col_valid (a_col_valid),
      .a_col_ready (gate_out.a_col_ready),
      .a_col_data  (a_col_data),
      .a_col_first (a_col_first),
      .a_col_last  (a_col_last),
      .a_col_poison(a_col_poison),
      .b_row_valid (b_row_valid),
      .b_row_ready (gate_out.b_row_ready),
      .b_row_data  (b_row_data),
      .b_row_err   (b_row_err),
      .wf_a        (gate_out.wf_a),
      .wf_b        (gate_out.wf_b),
      .wf_flags    (gate_out.wf_flags),
      .drain_free  (drain_free),
      .wf_launch   (gate_out.wf_launch)
  );

  // ==========================================================================
  // Input contract
  // ==========================================================================
  // Every tile starts with column 0 of a first chunk, so the first column
  // launched after reset carries a_col_first. A flush clears tile_poison in
  // both copies and also ends the wait.
  logic framed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) framed_q <= 1'b0;
    else if (flush || u_gold.launch) framed_q <= 1'b1;
  end

  always_comb assume (!u_gold.launch || framed_q || a_col_first);

  // ==========================================================================
  // Start and check
  // ==========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  always_comb begin
    if (start_q) assume (!rst_n);
  end

  always_comb assert (gold_out == gate_out);

  // Inductive strengthening: tile_poison may differ only before the first
  // launch or flush, and every other flop is equal.
  always_comb begin
    assert (!framed_q || u_gold.tile_poison == u_gate.tile_poison);
    assert (u_gold.drain_credit == u_gate.drain_credit);
    assert (u_gold.flush_age_q == u_gate.flush_age_q);
    assert (u_gold.launch_hold_q == u_gate.launch_hold_q);
    assert (u_gold.launch_flags == u_gate.launch_flags);
    assert (u_gold.g_flag_chain.flag_line == u_gate.g_flag_chain.flag_line);
  end

endmodule
