// ============================================================================
// tb_vec_top.sv : vector unit top-level testbench
// ============================================================================
module tb_vec_top;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
  import tb_common_pkg::*;
  import tb_vec_pkg::*;

  tb_cmx_if ifc ();
  tb_vec_env   env;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  int unsigned release_edges;

  initial begin
    ifc.clk = 1'b0;
    forever #1.25 ifc.clk = ~ifc.clk;
  end

  always @(posedge ifc.clk) ifc.cycle <= ifc.cycle + 1;

  // The block leaves reset on the second edge after rst_n rises
  always @(posedge ifc.clk or negedge ifc.rst_n) begin
    if (!ifc.rst_n) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end

  assign ifc.in_reset = !ifc.rst_n || release_edges < 2;

  // ==========================================================================
  // Design and port models
  // ==========================================================================
  cmx_axil_req_t axil_req;
  logic          rd_a_rsp_valid;
  cmx_rd_rsp_t   rd_a_rsp;
  logic          rd_b_rsp_valid;
  cmx_rd_rsp_t   rd_b_rsp;

  assign axil_req = '{
          aw_addr: ifc.aw_addr,
          aw_prot: 3'd0,
          aw_valid: ifc.aw_valid,
          w_data: ifc.w_data,
          w_strb: ifc.w_strb,
          w_valid: ifc.w_valid,
          b_ready: ifc.b_ready,
          ar_addr: ifc.ar_addr,
          ar_prot: 3'd0,
          ar_valid: ifc.ar_valid,
          r_ready: ifc.r_ready
      };

  cmx_vec_top #(
      .Cfg(CmxVecCfgDefault)
  ) dut (
      .clk           (ifc.clk),
      .rst_n         (ifc.rst_n),
      .axil_req      (axil_req),
      .axil_rsp      (ifc.axil_rsp),
      .irq           (ifc.irq),
      .rd_a_req_valid(ifc.rd_a_req_valid),
      .rd_a_req_ready(ifc.rd_a_req_ready),
      .rd_a_req      (ifc.rd_a_req),
      .rd_a_rsp_valid(rd_a_rsp_valid),
      .rd_a_rsp      (rd_a_rsp),
      .rd_b_req_valid(ifc.rd_b_req_valid),
      .rd_b_req_ready(ifc.rd_b_req_ready),
      .rd_b_req      (ifc.rd_b_req),
      .rd_b_rsp_valid(rd_b_rsp_valid),
      .rd_b_rsp      (rd_b_rsp),
      .wr_req_valid  (ifc.wr_req_valid),
      .wr_req_ready  (ifc.wr_req_ready),
      .wr_req        (ifc.wr_req)
  );

  tb_spad_rd #(
      .Port(PortA)
  ) spad_a (
      .clk       (ifc.clk),
      .rst_n     (ifc.rst_n),
      .latency   (ifc.rd_latency),
      .stall_pct (ifc.stall_a_pct),
      .hold      (ifc.hold_a),
      .stray     (ifc.stray_a),
      .req_valid (ifc.rd_a_req_valid),
      .req_ready (ifc.rd_a_req_ready),
      .req       (ifc.rd_a_req),
      .rsp_valid (rd_a_rsp_valid),
      .rsp       (rd_a_rsp),
      .accepted  (ifc.reads_a),
      .open_reads(ifc.open_a),
      .strays    (ifc.strays_a)
  );

  tb_spad_rd #(
      .Port(PortB)
  ) spad_b (
      .clk       (ifc.clk),
      .rst_n     (ifc.rst_n),
      .latency   (ifc.rd_latency),
      .stall_pct (ifc.stall_b_pct),
      .hold      (ifc.hold_b),
      .stray     (ifc.stray_b),
      .req_valid (ifc.rd_b_req_valid),
      .req_ready (ifc.rd_b_req_ready),
      .req       (ifc.rd_b_req),
      .rsp_valid (rd_b_rsp_valid),
      .rsp       (rd_b_rsp),
      .accepted  (ifc.reads_b),
      .open_reads(ifc.open_b),
      .strays    (ifc.strays_b)
  );

  tb_spad_wr spad_wr (
      .clk      (ifc.clk),
      .rst_n    (ifc.rst_n),
      .stall_pct(ifc.wr_stall_pct),
      .hold     (ifc.hold_wr),
      .limit    (ifc.write_limit),
      .req_valid(ifc.wr_req_valid),
      .req_ready(ifc.wr_req_ready),
      .req      (ifc.wr_req),
      .accepted (ifc.writes)
  );

  tb_checks checks (
      .clk           (ifc.clk),
      .rst_n         (ifc.rst_n),
      .axil_req      (axil_req),
      .axil_rsp      (ifc.axil_rsp),
      .rd_a_req_valid(ifc.rd_a_req_valid),
      .rd_a_req_ready(ifc.rd_a_req_ready),
      .rd_a_req      (ifc.rd_a_req),
      .rd_b_req_valid(ifc.rd_b_req_valid),
      .rd_b_req_ready(ifc.rd_b_req_ready),
      .rd_b_req      (ifc.rd_b_req),
      .wr_req_valid  (ifc.wr_req_valid),
      .wr_req_ready  (ifc.wr_req_ready),
      .wr_req        (ifc.wr_req)
  );

  // The gate-level netlist has none of the internal nets that coverage reads
`ifndef GLS
  tb_vec_coverage #(
      .Cfg(CmxVecCfgDefault)
  ) coverage (
      .ifc             (ifc),
      .axil_req        (axil_req),
      .rd_a_rsp_valid  (rd_a_rsp_valid),
      .rd_a_rsp        (rd_a_rsp),
      .rd_b_rsp_valid  (rd_b_rsp_valid),
      .rd_b_rsp        (rd_b_rsp),
      .stats_fifo_count(dut.u_rowmath.fifo_count),
      .out_buffer_count(dut.u_out.buffer_count),
      .credits_held_a  (dut.u_agen_a.open_q),
      .credits_held_b  (dut.u_agen_b.open_q)
  );
`endif

  // ==========================================================================
  // Monitors and main sequence
  // ==========================================================================
  always @(posedge ifc.clk) begin
    if (env != null) env.monitor_cycle();
  end

  initial begin
    int unsigned seed;
    ifc.cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    env = new(ifc);
    env.run();
  end

endmodule
