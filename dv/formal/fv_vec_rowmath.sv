// ============================================================================
// fv_vec_rowmath.sv : statistics FIFO proof harness
// ============================================================================
module fv_vec_rowmath
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          flush,
    input cmx_vec_desc_t cmd,
    input logic          cmd_start,
    input logic          sums_valid,
    input cmx_vec_sums_t sums,
    input logic          stats_pop
);

  localparam int unsigned Slots = 4;
  localparam int unsigned CountWidth = $clog2(Slots + 1) + 1;
  localparam int unsigned InvSumStage = FpRecipLatency;
  localparam int unsigned OutStage = 2 * FpMulLatency + 2 * FpAddLatency + FpRsqrtLatency;

  localparam cmx_vec_cfg_t Cfg = '{
      lanes: 16,
      spad_beats: 65536,
      ring_entries: 8,
      rd_outstanding: 4,
      rsp_depth: 4,
      stats_slots: Slots,
      out_depth: 4,
      param_channels: 256
  };

  typedef logic [CountWidth-1:0] count_t;

  // ==========================================================================
  // Row math
  // ==========================================================================
  logic           ready_valid;
  logic           ready_err;
  logic           stats_valid;
  cmx_vec_stats_t stats;

  cmx_vec_rowmath #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cmd        (cmd),
      .cmd_start  (cmd_start),
      .sums_valid (sums_valid),
      .sums       (sums),
      .ready_valid(ready_valid),
      .ready_err  (ready_err),
      .stats_valid(stats_valid),
      .stats      (stats),
      .stats_pop  (stats_pop)
  );

  // ==========================================================================
  // Sequencer contract
  // ==========================================================================
  // The sequencer holds a slot for every row from its port A job to its pop,
  // so rows entering row math and not yet popped never pass the slot count.
  // A row is popped only after its ready pulse, and a command starts only
  // once the last one has left. The counts wrap, so they are compared by
  // their differences, which stay within the slot count.
  count_t        entered_q;
  count_t        pushed_q;
  count_t        ready_q;
  count_t        popped_q;
  logic          restart;
  logic          flush_q;
  cmx_vec_desc_t cmd_q;
  logic          init_q = 1'b1;

  assign restart = cmd_start || flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= '0;
      pushed_q  <= '0;
      ready_q   <= '0;
      popped_q  <= '0;
      flush_q   <= 1'b0;
    end else begin
      flush_q <= flush;
      if (restart) begin
        entered_q <= '0;
        pushed_q  <= '0;
        ready_q   <= '0;
        popped_q  <= '0;
      end else begin
        entered_q <= entered_q + count_t'(sums_valid);
        pushed_q  <= pushed_q + count_t'(u_dut.push);
        ready_q   <= ready_q + count_t'(ready_valid);
        popped_q  <= popped_q + count_t'(stats_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    cmd_q  <= cmd;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n) begin
      assume (!(cmd_start && flush));
      assume (init_q || cmd_start || cmd == cmd_q);
      assume (!cmd_start || entered_q == popped_q);
      assume (!sums_valid || (!restart && entered_q - popped_q < count_t'(Slots)));
      assume (!stats_pop || (!restart && ready_q != popped_q));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Every push finds room, one ready pulse a push, one pop a ready row
  assert property (@(posedge clk) !rst_n || !u_dut.push || u_dut.push_ready);
  assert property (@(posedge clk) !rst_n || !stats_pop || stats_valid);
  assert property (@(posedge clk) !rst_n || ready_q == pushed_q ||
                   (ready_q + 1'b1 == pushed_q && ready_valid));
  assert property (@(posedge clk) !rst_n || u_dut.fifo_count == (pushed_q - popped_q));
  assert property (@(posedge clk) !rst_n || ready_q - popped_q <= pushed_q - popped_q);
  assert property (@(posedge clk) !rst_n || pushed_q - popped_q <= entered_q - popped_q);

  // Rows in the pipeline are those entered and not yet pushed. A SOFTMAX
  // row leaves at the reciprocal, so the later stages are empty.
  logic   [5:0] in_flight;
  count_t       not_pushed;

  assign not_pushed = entered_q - pushed_q;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s <= OutStage; s++) in_flight += 6'(u_dut.valid_q[s]);
  end

  assert property (@(posedge clk) !rst_n || 6'(not_pushed) == in_flight);
  assert property (@(posedge clk) !rst_n || cmd.opcode != VOP_SOFTMAX ||
                   u_dut.valid_q[OutStage:InvSumStage+1] == '0);
  assert property (@(posedge clk) !rst_n || entered_q - popped_q <= count_t'(Slots));

  // Fill levels of the FIFO's RAM and output stage agree
  assert property (@(posedge clk) !rst_n || u_dut.u_fifo.fill ==
                   u_dut.u_fifo.ram_fill + u_dut.u_fifo.read_pending + u_dut.u_fifo.stage_fill);
  assert property (@(posedge clk) !rst_n ||
                   u_dut.u_fifo.stage_fill + u_dut.u_fifo.read_pending <= 2'd2);
  assert property (@(posedge clk) !rst_n || u_dut.fifo_count == '0 || stats_valid);

  // Nothing left in the pipeline or the FIFO after a flush
  assert property (@(posedge clk) !rst_n || !flush_q ||
                   (u_dut.fifo_count == '0 && !stats_valid && u_dut.valid_q == '0 &&
                    !ready_valid));

endmodule
