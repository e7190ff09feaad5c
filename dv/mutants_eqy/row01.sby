# ============================================================================
# row01.sby : cmx_agen_b flush value of tile_pset, miter from reset
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS cmx_pkg.sv cmx_fifo.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
flatten
opt_merge -share_all
opt -fast

[files]
cmx_pkg.sv gold/rtl/cmx_pkg.sv
cmx_fifo.sv gold/rtl/cmx_fifo.sv
gold.sv gold/rtl/cmx_agen_b.sv
gate.sv gate/rtl/cmx_agen_b.sv

[file miter.sv]
module miter
  import cmx_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         halt,
    input logic         cmd_start,
    input cmx_desc_t    cmd,
    input logic         tok_valid,
    input cmx_tile_t    tok,
    input logic         req_ready,
    input logic         credit_ret,
    input logic         pset_free
);

  typedef struct packed {
    logic         tok_ready;
    logic         req_valid;
    cmx_rd_req_t  req;
    logic         ent_valid;
    cmx_b_entry_t ent;
  } result_t;

  result_t gold_out;
  result_t gate_out;

  // ==========================================================================
  // Gold and gate on shared inputs
  // ==========================================================================
  cmx_agen_b u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .halt      (halt),
      .cmd_start (cmd_start),
      .cmd       (cmd),
      .tok_valid (tok_valid),
      .tok_ready (gold_out.tok_ready),
      .tok       (tok),
      .req_valid (gold_out.req_valid),
      .req_ready (req_ready),
      .req       (gold_out.req),
      .ent_valid (gold_out.ent_valid),
      .ent       (gold_out.ent),
      .credit_ret(credit_ret),
      .pset_free (pset_free)
  );

  gate_cmx_agen_b u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .halt      (halt),
      .cmd_start (cmd_start),
      .cmd       (cmd),
      .tok_valid (tok_valid),
      .tok_ready (gate_out.tok_ready),
      .tok       (tok),
      .req_valid (gate_out.req_valid),
      .req_ready (req_ready),
      .req       (gate_out.req),
      .ent_valid (gate_out.ent_valid),
      .ent       (gate_out.ent),
      .credit_ret(credit_ret),
      .pset_free (pset_free)
  );

  // ==========================================================================
  // Start and check
  // ==========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  // Flops without a reset power up equal in both copies
  always_comb begin
    if (start_q) begin
      assume (!rst_n);
      assume (u_gold.u_out_fifo.mem[0] == u_gate.u_out_fifo.mem[0]);
      assume (u_gold.u_out_fifo.mem[1] == u_gate.u_out_fifo.mem[1]);
    end
  end

  always_comb assert (gold_out == gate_out);

endmodule
