// ============================================================================
// fv_vec_seq.sv : vector row loop and statistics slot proof harness
// ============================================================================
module fv_vec_seq
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter int unsigned Slots   = 4,
    parameter int unsigned MaxRows = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input cmx_axil_req_t                axil_req,
    input logic                         desc_req_ready,
    input logic                         desc_rsp_valid,
    input logic                         desc_rsp_err,
    input logic          [BeatBits-1:0] desc_rsp_data,
    input logic          [         7:0] chk_code,
    input logic                         row_a_ready,
    input logic                         row_b_ready,
    input logic                         pload_ready,
    input logic                         sums_valid,
    input cmx_vec_sums_t                sums,
    input logic                         stats_pop,
    input logic                         load_done,
    input logic                         load_err,
    input logic                         row_done_valid,
    input cmx_vec_done_t                row_done,
    input logic          [        31:0] nan_count,
    input logic          [        31:0] subnormal_count,
    input logic                         nan_zeroed,
    input logic          [        31:0] sat_count,
    input logic                         nan_out,
    input logic                         rd_a_idle,
    input logic                         rd_b_idle,
    input logic                         wr_idle,
    input logic          [         2:0] watch_row
);

  localparam int unsigned CheckStages = 5;
  localparam int unsigned CountWidth = 3;
  localparam int unsigned SlotCountWidth = $clog2(Slots + 1);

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
  localparam cmx_cfg_t CsrCfg = '{
      dim: CmxCfgDefault.dim,
      spad_beats: Cfg.spad_beats,
      ring_entries: Cfg.ring_entries,
      acc_width: CmxCfgDefault.acc_width,
      rd_outstanding: Cfg.rd_outstanding,
      token_depth: CmxCfgDefault.token_depth,
      b_fifo_depth: CmxCfgDefault.b_fifo_depth,
      a_slots: CmxCfgDefault.a_slots
  };
  localparam int unsigned SlotWidth = $clog2(Cfg.ring_entries);

  typedef logic [CountWidth-1:0] count_t;

  // ==========================================================================
  // Registers, row loop and row math
  // ==========================================================================
  logic                                 enable;
  logic                                 abort;
  logic              [            15:0] ring_base;
  logic              [RingIdxWidth-1:0] ring_tail;
  logic                                 head_wr;
  logic              [RingIdxWidth-1:0] head_wr_value;
  logic              [RingIdxWidth-1:0] ring_head;
  logic                                 seq_idle;
  logic                                 seq_busy;
  logic                                 seq_aborting;
  logic                                 status_wr;
  logic              [   SlotWidth-1:0] status_wr_slot;
  cmx_status_entry_t                    status_wr_entry;
  logic                                 retire;
  logic                                 retire_irq;
  logic                                 retire_error;
  logic                                 abort_done;
  logic                                 empty_row_event;
  logic                                 desc_req_valid;
  cmx_rd_req_t                          desc_req;
  cmx_rd_rsp_t                          desc_rsp;
  logic                                 chk_in_valid;
  logic                                 chk_out_valid;
  logic                                 chk_busy;
  cmx_vec_desc_t                        cmd;
  logic                                 cmd_start;
  logic                                 flush;
  logic                                 halt;
  logic                                 row_a_valid;
  cmx_vec_row_t                         row_a;
  logic                                 row_b_valid;
  cmx_vec_row_t                         row_b;
  logic                                 pload_valid;
  cmx_vec_pload_t                       pload;
  logic                                 ready_valid;
  logic                                 ready_err;

  cmx_csr #(
      .Cfg        (CsrCfg),
      .IdValue    (VecIdValue),
      .ConfigValue(32'h0)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .axil_req       (axil_req),
      .axil_rsp       (),
      .irq            (),
      .enable         (enable),
      .abort          (abort),
      .ring_base      (ring_base),
      .ring_tail      (ring_tail),
      .head_wr        (head_wr),
      .head_wr_value  (head_wr_value),
      .ring_head      (ring_head),
      .seq_idle       (seq_idle),
      .seq_busy       (seq_busy),
      .seq_aborting   (seq_aborting),
      .status_wr      (status_wr),
      .status_wr_slot (status_wr_slot),
      .status_wr_entry(status_wr_entry),
      .retire         (retire),
      .retire_irq     (retire_irq),
      .retire_error   (retire_error),
      .abort_done     (abort_done),
      .count_event    (empty_row_event)
  );

  cmx_vec_desc_t desc_view;

  assign desc_rsp.err  = desc_rsp_err;
  assign desc_rsp.data = desc_rsp_data;
  assign desc_view     = cmx_vec_desc_t'(desc_rsp_data);

  cmx_vec_seq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .abort          (abort),
      .ring_base      (ring_base),
      .ring_tail      (ring_tail),
      .head_wr        (head_wr),
      .head_wr_value  (head_wr_value),
      .ring_head      (ring_head),
      .seq_idle       (seq_idle),
      .seq_busy       (seq_busy),
      .seq_aborting   (seq_aborting),
      .status_wr      (status_wr),
      .status_wr_slot (status_wr_slot),
      .status_wr_entry(status_wr_entry),
      .retire         (retire),
      .retire_irq     (retire_irq),
      .retire_error   (retire_error),
      .abort_done     (abort_done),
      .empty_row_event(empty_row_event),
      .desc_req_valid (desc_req_valid),
      .desc_req_ready (desc_req_ready),
      .desc_req       (desc_req),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp       (desc_rsp),
      .chk_in_valid   (chk_in_valid),
      .chk_in_desc    (),
      .chk_out_valid  (chk_out_valid),
      .chk_out_code   (chk_code),
      .chk_busy       (chk_busy),
      .cmd            (cmd),
      .cmd_start      (cmd_start),
      .flush          (flush),
      .halt           (halt),
      .row_a_valid    (row_a_valid),
      .row_a_ready    (row_a_ready),
      .row_a          (row_a),
      .row_b_valid    (row_b_valid),
      .row_b_ready    (row_b_ready),
      .row_b          (row_b),
      .pload_valid    (pload_valid),
      .pload_ready    (pload_ready),
      .pload          (pload),
      .ready_valid    (ready_valid),
      .ready_err      (ready_err),
      .stats_pop      (stats_pop),
      .load_done      (load_done),
      .load_err       (load_err),
      .row_done_valid (row_done_valid),
      .row_done       (row_done),
      .nan_count      (nan_count),
      .subnormal_count(subnormal_count),
      .nan_zeroed     (nan_zeroed),
      .sat_count      (sat_count),
      .nan_out        (nan_out),
      .rd_a_idle      (rd_a_idle),
      .rd_b_idle      (rd_b_idle),
      .wr_idle        (wr_idle)
  );

  // Row math is cut to its contract: one ready pulse a row, in row order,
  // for the rows whose sums came back from port A
  assign ready_valid = sums_valid;
  assign ready_err   = sums.err;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Validation is a fixed five-stage pipeline whose verdict is left free
  logic [CheckStages-1:0] check_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_stage <= '0;
    else check_stage <= {check_stage[CheckStages-2:0], chk_in_valid};
  end

  assign chk_out_valid = check_stage[CheckStages-1];
  assign chk_busy      = |check_stage;

  // The descriptor read is answered once, no earlier than the next cycle
  logic [1:0] desc_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_open <= '0;
    else desc_open <= desc_open + 2'(desc_req_valid && desc_req_ready) - 2'(desc_rsp_valid);
  end

  // Per-command progress of the datapath, cleared by a start or a flush
  count_t a_taken_q;
  count_t sums_q;
  count_t ready_q;
  count_t b_taken_q;
  count_t popped_q;
  count_t done_q;
  count_t last_index_q;
  logic   last_taken_q;
  logic   pload_taken_q;
  logic   loaded_q;
  logic   load_err_q;
  logic   a_take;
  logic   b_take;
  logic   restart;

  assign a_take  = row_a_valid && row_a_ready;
  assign b_take  = row_b_valid && row_b_ready;
  assign restart = cmd_start || flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_taken_q     <= '0;
      sums_q        <= '0;
      ready_q       <= '0;
      b_taken_q     <= '0;
      popped_q      <= '0;
      done_q        <= '0;
      last_index_q  <= '0;
      last_taken_q  <= 1'b0;
      pload_taken_q <= 1'b0;
      loaded_q      <= 1'b0;
      load_err_q    <= 1'b0;
    end else if (restart) begin
      a_taken_q     <= '0;
      sums_q        <= '0;
      ready_q       <= '0;
      b_taken_q     <= '0;
      popped_q      <= '0;
      done_q        <= '0;
      last_index_q  <= '0;
      last_taken_q  <= 1'b0;
      pload_taken_q <= 1'b0;
      loaded_q      <= 1'b0;
      load_err_q    <= 1'b0;
    end else begin
      a_taken_q <= a_taken_q + count_t'(a_take);
      sums_q    <= sums_q + count_t'(sums_valid);
      ready_q   <= ready_q + count_t'(ready_valid);
      b_taken_q <= b_taken_q + count_t'(b_take);
      popped_q  <= popped_q + count_t'(stats_pop);
      done_q    <= done_q + count_t'(row_done_valid);
      if (b_take && row_b.last) begin
        last_taken_q <= 1'b1;
        last_index_q <= b_taken_q;
      end
      if (pload_valid && pload_ready) pload_taken_q <= 1'b1;
      if (load_done) loaded_q <= 1'b1;
      load_err_q <= load_err;
    end
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  // The datapath between the jobs and the pulses that come back keeps row
  // order, so each pulse is told only how many rows may have reached it.
  // The abort bound leaves the pulses free.
  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n) begin
      assume (!desc_rsp_valid || desc_open != '0);
`ifndef FV_VEC_ABORT_BOUND
      assume (!desc_rsp_valid || desc_rsp_err ||
              (desc_view.rows != '0 && desc_view.rows <= VecCountWidth'(MaxRows)));
      assume (!sums_valid || (!restart && sums_q < a_taken_q));
      assume (!stats_pop || (!restart && popped_q < b_taken_q));
      assume (!row_done_valid || (!restart && done_q < popped_q));
      assume (!row_done_valid || row_done.cmd_last == (last_taken_q && done_q == last_index_q));
      assume (!load_done || (!restart && pload_taken_q && !loaded_q));
      assume (!load_err || load_err_q || (!restart && pload_taken_q && !loaded_q));
      assume (!load_err_q || load_err);
`endif
    end
  end

  // ==========================================================================
  // Command accounting
  // ==========================================================================
  logic       open_q;
  logic       status_seen_q;
  logic       running_q;
  logic       aborted_q;
  logic       loop_seen_q;
  logic       flush_q;
  logic       accept;
  logic [1:0] err_bits_q    [MaxRows];

  assign accept = u_dut.accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      status_seen_q <= 1'b0;
      running_q     <= 1'b0;
      aborted_q     <= 1'b0;
      loop_seen_q   <= 1'b0;
      flush_q       <= 1'b0;
    end else begin
      flush_q <= flush;
      if (accept) begin
        open_q        <= 1'b1;
        status_seen_q <= 1'b0;
        aborted_q     <= 1'b0;
        loop_seen_q   <= 1'b0;
      end else begin
        if (retire) open_q <= 1'b0;
        if (status_wr) status_seen_q <= 1'b1;
      end
      if (cmd_start) running_q <= 1'b1;
      else if (retire || flush) running_q <= 1'b0;
      if (halt && open_q) aborted_q <= 1'b1;
      if (u_dut.loop_done) loop_seen_q <= 1'b1;
    end
  end

  // Statistics error of each row as row math reports it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < MaxRows; r++) err_bits_q[r] <= '0;
    end else if (restart) begin
      for (int r = 0; r < MaxRows; r++) err_bits_q[r] <= '0;
    end else if (ready_valid && ready_q < count_t'(MaxRows)) begin
      err_bits_q[ready_q] <= {1'b1, ready_err};
    end
  end

  logic [CountWidth-1:0] rows;
  logic                  b_skip;

  assign rows   = CountWidth'(cmd.rows);
  assign b_skip = err_bits_q[b_taken_q][0] || load_err;

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FV_VEC_ROWS
  // Row jobs of each pass in row order, once each, the last one marked
  assert property (@(posedge clk) !rst_n || !a_take ||
                   (running_q && a_taken_q < rows && row_a.row == VecRowWidth'(a_taken_q) &&
                    row_a.last == (a_taken_q == rows - 1'b1)));
  assert property (@(posedge clk) !rst_n || !b_take ||
                   (running_q && b_taken_q < rows && b_taken_q < ready_q &&
                    row_b.row == VecRowWidth'(b_taken_q) &&
                    row_b.last == (b_taken_q == rows - 1'b1)));

  // A row is skipped on port B exactly when its statistics or the load failed
  assert property (@(posedge clk) !rst_n || !b_take || err_bits_q[b_taken_q][1]);
  assert property (@(posedge clk) !rst_n || !b_take || row_b.skip == b_skip);
  assert property (@(posedge clk) !rst_n || !row_b_valid || cmd.opcode == VOP_SOFTMAX || loaded_q);

  // No job outside a started command
  assert property (@(posedge clk) !rst_n || !(row_a_valid || row_b_valid || pload_valid) ||
                   running_q);

  // The loop ends once, after the last row, and only a finished or aborted
  // command retires
  assert property (@(posedge clk) !rst_n || !row_done_valid || done_q < rows);
  assert property (@(posedge clk) !rst_n || !u_dut.loop_done ||
                   (running_q && !loop_seen_q && done_q == rows));
  assert property (@(posedge clk) !rst_n || !retire || !running_q || loop_seen_q || aborted_q);
  assert property (@(posedge clk) !rst_n || !accept || !open_q || retire);
  assert property (@(posedge clk) !rst_n || !retire || (open_q && status_seen_q));
  assert property (@(posedge clk) !rst_n || !status_wr || (open_q && !status_seen_q));
`endif

`ifdef FV_VEC_SLOTS
  // Statistics slots, taken when the port A job is formed and freed by the pop
  logic                      form_a;
  logic [SlotCountWidth-1:0] formed_q;
  logic [SlotCountWidth-1:0] slots_used;

  assign form_a     = u_dut.pass_load[0];
  assign slots_used = u_dut.slots_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) formed_q <= '0;
    else if (restart) formed_q <= '0;
    else formed_q <= formed_q + SlotCountWidth'(form_a);
  end

  // One slot a formed row until its pop, never more than the FIFO holds
  assert property (@(posedge clk) !rst_n || !running_q ||
                   slots_used == formed_q - SlotCountWidth'(popped_q));
  assert property (@(posedge clk) !rst_n || slots_used <= SlotCountWidth'(Slots));
  assert property (@(posedge clk) !rst_n || !form_a ||
                   (slots_used < SlotCountWidth'(Slots) && formed_q < SlotCountWidth'(rows)));

  // Rows sent to row math and not yet popped stay within the FIFO depth
  assert property (@(posedge clk) !rst_n ||
                   SlotCountWidth'(a_taken_q) - SlotCountWidth'(popped_q) <= SlotCountWidth'(Slots));

  // Every slot returned at the loop end, and nothing left after a flush
  assert property (@(posedge clk) !rst_n || !u_dut.loop_done ||
                   (slots_used == '0 && formed_q == SlotCountWidth'(rows) && a_taken_q == rows &&
                    popped_q == rows));
  assert property (@(posedge clk) !rst_n || !flush_q ||
                   (slots_used == '0 && u_dut.ready_rows_q == '0 && !u_dut.err_pop_valid &&
                    !row_a_valid && !row_b_valid && !pload_valid));
`endif

`ifdef FV_VEC_ABORT_BOUND
  // ==========================================================================
  // Abort bound
  // ==========================================================================
  // The port holds a request at most AcceptStall cycles and answers a read
  // at most ReadLatency cycles after taking it. The units behind the idle
  // inputs are abstracted: each reports idle from PortQuiet cycles after
  // halt rises until the flush, as in the matrix engine's abort proof.
  localparam int unsigned AbortBound = `FV_VEC_ABORT_LIMIT;

  `include "fv_abort_env.svh"
`endif

`ifdef FV_VEC_ROW_BOUND
  // ==========================================================================
  // Row completion bound
  // ==========================================================================
  // Ports that do not stall: each unit takes a presented job within JobWait
  // cycles, and the oldest row waiting at each stage of the datapath leaves
  // it within the stage's latency. A watched row, chosen freely, is timed
  // from the cycle its port A job is formed to its row done. No abort is
  // taken, as an aborted row is never done.
  localparam int unsigned JobWait = 2;
  localparam int unsigned StatsLatency = 8;
  localparam int unsigned PopLatency = 4;
  localparam int unsigned DoneLatency = 4;
  localparam int unsigned LoadLatency = 8;
  localparam int unsigned RowBound = `FV_VEC_ROW_LIMIT;
  localparam int unsigned CommandBound = `FV_VEC_COMMAND_LIMIT;

  logic   [3:0] a_wait_q;
  logic   [3:0] b_wait_q;
  logic   [3:0] pload_wait_q;
  logic   [3:0] stats_age_q;
  logic   [3:0] pop_age_q;
  logic   [3:0] done_age_q;
  logic   [3:0] load_age_q;
  logic   [6:0] row_age_q;
  logic   [6:0] command_age_q;
  logic         row_open_q;
  logic         command_open_q;
  count_t       formed_rows_q;
  count_t       watch_q;

  always_ff @(posedge clk) watch_q <= watch_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_wait_q       <= '0;
      b_wait_q       <= '0;
      pload_wait_q   <= '0;
      stats_age_q    <= '0;
      pop_age_q      <= '0;
      done_age_q     <= '0;
      load_age_q     <= '0;
      row_age_q      <= '0;
      command_age_q  <= '0;
      row_open_q     <= 1'b0;
      command_open_q <= 1'b0;
      formed_rows_q  <= '0;
    end else begin
      a_wait_q <= (row_a_valid && !row_a_ready) ? a_wait_q + 1'b1 : '0;
      b_wait_q <= (row_b_valid && !row_b_ready) ? b_wait_q + 1'b1 : '0;
      pload_wait_q <= (pload_valid && !pload_ready) ? pload_wait_q + 1'b1 : '0;
      stats_age_q <= (ready_q < a_taken_q && !ready_valid && !restart) ? stats_age_q + 1'b1 : '0;
      pop_age_q <= (popped_q < b_taken_q && !stats_pop && !restart) ? pop_age_q + 1'b1 : '0;
      done_age_q <= (done_q < popped_q && !row_done_valid && !restart) ? done_age_q + 1'b1 : '0;
      load_age_q <= (pload_taken_q && !loaded_q && !load_done && !restart) ? load_age_q + 1'b1 : '0;

      if (restart) formed_rows_q <= '0;
      else formed_rows_q <= formed_rows_q + count_t'(u_dut.pass_load[0]);

      if (restart) begin
        row_open_q <= 1'b0;
        row_age_q  <= '0;
      end else if (u_dut.pass_load[0] && formed_rows_q == watch_q) begin
        row_open_q <= 1'b1;
        row_age_q  <= 7'd1;
      end else if (row_done_valid && done_q == watch_q) begin
        row_open_q <= 1'b0;
      end else if (row_open_q && row_age_q != '1) begin
        row_age_q <= row_age_q + 1'b1;
      end

      if (cmd_start) begin
        command_open_q <= 1'b1;
        command_age_q  <= 7'd1;
      end else if (u_dut.loop_done || halt || flush) begin
        command_open_q <= 1'b0;
      end else if (command_open_q && command_age_q != '1) begin
        command_age_q <= command_age_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (!init_q) assume (watch_row == watch_q);
    if (rst_n) begin
      assume (!abort);
      assume (32'(a_wait_q) < JobWait - 1 || !row_a_valid || row_a_ready);
      assume (32'(b_wait_q) < JobWait - 1 || !row_b_valid || row_b_ready);
      assume (32'(pload_wait_q) < JobWait - 1 || !pload_valid || pload_ready);
      assume (32'(stats_age_q) < StatsLatency - 1 || ready_q == a_taken_q || ready_valid || restart);
      assume (32'(pop_age_q) < PopLatency - 1 || popped_q == b_taken_q || stats_pop || restart);
      assume (32'(done_age_q) < DoneLatency - 1 || done_q == popped_q || row_done_valid || restart);
      assume (32'(load_age_q) < LoadLatency - 1 || !pload_taken_q || loaded_q || load_done || restart);
    end
  end

`ifdef FV_VEC_COMMAND
  assert property (@(posedge clk) !rst_n || !command_open_q || 32'(command_age_q) <= CommandBound);
`else
  assert property (@(posedge clk) !rst_n || !row_open_q || 32'(row_age_q) <= RowBound);
`endif
`endif

endmodule
