// ============================================================================
// fv_cmx_seq.sv : sequencer retirement and abort proof harness
// ============================================================================
module fv_cmx_seq
  import cmx_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input cmx_axil_req_t                axil_req,
    input logic                         desc_req_ready,
    input logic                         desc_rsp_valid,
    input logic                         desc_rsp_err,
    input logic          [BeatBits-1:0] desc_rsp_data,
    input logic          [         7:0] chk_code,
    input logic                         tok_a_ready,
    input logic                         tok_b_ready,
    input logic                         tok_o_ready,
    input logic                         tile_done,
    input logic                         tile_done_last,
    input logic          [        15:0] suppressed_count,
    input logic          [        31:0] sat_count,
    input logic                         nan_out,
    input logic          [        31:0] a_nan_count,
    input logic          [        31:0] a_subnormal_count,
    input logic                         a_nan_zeroed,
    input logic          [        31:0] b_nan_count,
    input logic          [        31:0] b_subnormal_count,
    input logic                         b_nan_zeroed,
    input logic                         rd_a_idle,
    input logic                         rd_b_idle,
    input logic                         wr_idle
);

  localparam cmx_cfg_t Cfg = cmx_cfg(8);
  localparam int unsigned SlotWidth = $clog2(Cfg.ring_entries);
  localparam int unsigned CheckStages = 5;

  // ==========================================================================
  // Registers and sequencer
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
  logic                                 desc_req_valid;
  cmx_rd_req_t                          desc_req;
  cmx_rd_rsp_t                          desc_rsp;
  logic                                 chk_in_valid;
  logic                                 chk_out_valid;
  logic                                 chk_busy;
  cmx_desc_t                            cmd;
  logic                                 cmd_start;
  logic                                 flush;
  logic                                 halt;
  logic                                 tok_a_valid;
  logic                                 tok_b_valid;
  logic                                 tok_o_valid;

  cmx_csr #(
      .Cfg(Cfg)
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
      .count_event    (1'b0)
  );

  assign desc_rsp.err  = desc_rsp_err;
  assign desc_rsp.data = desc_rsp_data;

  cmx_seq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .abort            (abort),
      .ring_base        (ring_base),
      .ring_tail        (ring_tail),
      .head_wr          (head_wr),
      .head_wr_value    (head_wr_value),
      .ring_head        (ring_head),
      .seq_idle         (seq_idle),
      .seq_busy         (seq_busy),
      .seq_aborting     (seq_aborting),
      .status_wr        (status_wr),
      .status_wr_slot   (status_wr_slot),
      .status_wr_entry  (status_wr_entry),
      .retire           (retire),
      .retire_irq       (retire_irq),
      .retire_error     (retire_error),
      .abort_done       (abort_done),
      .desc_req_valid   (desc_req_valid),
      .desc_req_ready   (desc_req_ready),
      .desc_req         (desc_req),
      .desc_rsp_valid   (desc_rsp_valid),
      .desc_rsp         (desc_rsp),
      .chk_in_valid     (chk_in_valid),
      .chk_in_desc      (),
      .chk_out_valid    (chk_out_valid),
      .chk_out_code     (chk_code),
      .chk_busy         (chk_busy),
      .cmd              (cmd),
      .cmd_start        (cmd_start),
      .flush            (flush),
      .halt             (halt),
      .tok_a_valid      (tok_a_valid),
      .tok_a_ready      (tok_a_ready),
      .tok_a            (),
      .tok_b_valid      (tok_b_valid),
      .tok_b_ready      (tok_b_ready),
      .tok_b            (),
      .tok_o_valid      (tok_o_valid),
      .tok_o_ready      (tok_o_ready),
      .tok_o            (),
      .tile_done        (tile_done),
      .tile_done_last   (tile_done_last),
      .suppressed_count (suppressed_count),
      .sat_count        (sat_count),
      .nan_out          (nan_out),
      .a_nan_count      (a_nan_count),
      .a_subnormal_count(a_subnormal_count),
      .a_nan_zeroed     (a_nan_zeroed),
      .b_nan_count      (b_nan_count),
      .b_subnormal_count(b_subnormal_count),
      .b_nan_zeroed     (b_nan_zeroed),
      .rd_a_idle        (rd_a_idle),
      .rd_b_idle        (rd_b_idle),
      .wr_idle          (wr_idle)
  );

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

  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n) begin
      assume (!desc_rsp_valid || desc_open != '0);
      assume (!tile_done_last || tile_done);
    end
  end

  // ==========================================================================
  // Command accounting
  // ==========================================================================
  logic                    open_q;
  logic                    status_seen_q;
  logic [   SlotWidth-1:0] slot_q;
  logic                    accept;
  logic [   SlotWidth-1:0] accept_slot;
  logic                    quiet_q;
  logic                    checked_q;
  logic [RingIdxWidth-1:0] head_q;
  logic                    retire_q;
  logic                    head_wr_q;

  // A prefetched command is accepted in the cycle its predecessor retires
  assign accept      = u_dut.accept;
  assign accept_slot = retire ? SlotWidth'(ring_head + 1'b1) : SlotWidth'(ring_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      status_seen_q <= 1'b0;
      slot_q        <= '0;
      quiet_q       <= 1'b0;
      checked_q     <= 1'b0;
    end else begin
      checked_q <= 1'b1;
      if (accept) begin
        open_q        <= 1'b1;
        status_seen_q <= 1'b0;
        slot_q        <= accept_slot;
      end else begin
        if (retire) open_q <= 1'b0;
        if (status_wr) status_seen_q <= 1'b1;
      end
      if (enable) quiet_q <= 1'b0;
      else if (abort_done) quiet_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    head_q    <= ring_head;
    retire_q  <= retire;
    head_wr_q <= head_wr;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // One command at a time, and no retirement without an accepted command
  assert property (@(posedge clk) !rst_n || !accept || !open_q || retire);
  assert property (@(posedge clk) !rst_n || !retire || open_q);

  // Exactly one status entry, at the command's own slot, before it retires
  assert property (@(posedge clk) !rst_n || !status_wr ||
                   (open_q && !status_seen_q && status_wr_slot == slot_q));
  assert property (@(posedge clk) !rst_n || !retire ||
                   (status_seen_q && SlotWidth'(ring_head) == slot_q));

  // The head moves only by one on a retirement, or by a head write
  assert property (@(posedge clk) !rst_n || !checked_q || head_wr_q ||
                   ring_head == (retire_q ? head_q + 1'b1 : head_q));

  // No port request and no command start from ABORT_DONE until ENABLE
  assert property (@(posedge clk) !rst_n || enable || !(abort_done || quiet_q) ||
                   (!desc_req_valid && !tok_a_valid && !tok_b_valid && !tok_o_valid &&
                    !cmd_start && !accept));

  // Status counts of two sides stop at the maximum
  logic [32:0] nan_sum;
  logic [32:0] subnormal_sum;

  assign nan_sum       = {1'b0, a_nan_count} + {1'b0, b_nan_count};
  assign subnormal_sum = {1'b0, a_subnormal_count} + {1'b0, b_subnormal_count};

  assert property (@(posedge clk) u_dut.run_entry.nan_count ==
                   (nan_sum[32] ? 32'hFFFF_FFFF : nan_sum[31:0]));
  assert property (@(posedge clk) u_dut.run_entry.subnormal_count ==
                   (subnormal_sum[32] ? 32'hFFFF_FFFF : subnormal_sum[31:0]));

`ifdef FV_ABORT_BOUND
  // ==========================================================================
  // Abort bound
  // ==========================================================================
  // The port holds a request at most AcceptStall cycles and answers a read
  // at most ReadLatency cycles after taking it. The units behind the idle
  // inputs are abstracted: each reports idle from PortQuiet cycles after
  // halt rises until the flush. That allows two queued requests to be taken
  // and the last read to be answered, with one answer and one stall more
  // as margin.
  localparam int unsigned AbortBound = 110;

  `include "fv_abort_env.svh"
`endif

endmodule
