// ============================================================================
// cmx_seq_sva.sv : sequencer retirement and abort checker
// ============================================================================
`default_nettype none

module cmx_seq_sva #(
    parameter int unsigned SlotWidth = 6
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             enable,
    input logic                             accept,
    input logic                             retire,
    input logic                             status_wr,
    input logic [            SlotWidth-1:0] status_wr_slot,
    input logic [cmx_pkg::RingIdxWidth-1:0] ring_head,
    input logic                             head_wr,
    input logic                             abort_done,
    input logic                             desc_req_valid,
    input logic                             tok_a_valid,
    input logic                             tok_b_valid,
    input logic                             tok_o_valid,
    input logic                             cmd_start,
    input logic [                     31:0] a_nan_count,
    input logic [                     31:0] b_nan_count,
    input logic [                     31:0] a_subnormal_count,
    input logic [                     31:0] b_subnormal_count,
    input logic [                     31:0] entry_nan_count,
    input logic [                     31:0] entry_subnormal_count
);

  // --------------------------------------------------------------------------
  // Open command
  // --------------------------------------------------------------------------
  logic                 open_q;
  logic                 status_seen_q;
  logic [SlotWidth-1:0] slot_q;
  logic [SlotWidth-1:0] accept_slot;
  logic                 quiet_q;

  assign accept_slot = retire ? SlotWidth'(ring_head + 1'b1) : SlotWidth'(ring_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      status_seen_q <= 1'b0;
      slot_q        <= '0;
      quiet_q       <= 1'b0;
    end else begin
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

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !open_q || retire)
  else $error("cmx_seq_sva: command accepted over an open command");

  assert property (@(posedge clk) disable iff (!rst_n) retire |-> open_q && status_seen_q &&
                   SlotWidth'(ring_head) == slot_q)
  else $error("cmx_seq_sva: retirement without its accepted command and status entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      status_wr |-> open_q && !status_seen_q && status_wr_slot == slot_q)
  else $error("cmx_seq_sva: status entry repeated or at another slot");

  assert property (@(posedge clk) disable iff (!rst_n) !head_wr |=> ring_head == $past(
      ring_head
  ) + cmx_pkg::RingIdxWidth'($past(
      retire
  )))
  else $error("cmx_seq_sva: head moved other than by one retirement");

  assert property (@(posedge clk) disable iff (!rst_n)
      (abort_done || quiet_q) && !enable |-> !desc_req_valid && !tok_a_valid && !tok_b_valid &&
      !tok_o_valid && !cmd_start && !accept)
  else $error("cmx_seq_sva: request between ABORT_DONE and ENABLE");

  // Status counts of the two operand sides stop at the maximum
  logic [32:0] nan_sum;
  logic [32:0] subnormal_sum;

  assign nan_sum       = {1'b0, a_nan_count} + {1'b0, b_nan_count};
  assign subnormal_sum = {1'b0, a_subnormal_count} + {1'b0, b_subnormal_count};

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_nan_count == (nan_sum[32] ? '1 : nan_sum[31:0]) &&
      entry_subnormal_count == (subnormal_sum[32] ? '1 : subnormal_sum[31:0]))
  else $error("cmx_seq_sva: status count sum wrapped");

endmodule

bind cmx_seq cmx_seq_sva #(
    .SlotWidth($clog2(Cfg.ring_entries))
) u_seq_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .enable               (enable),
    .accept               (accept),
    .retire               (retire),
    .status_wr            (status_wr),
    .status_wr_slot       (status_wr_slot),
    .ring_head            (ring_head),
    .head_wr              (head_wr),
    .abort_done           (abort_done),
    .desc_req_valid       (desc_req_valid),
    .tok_a_valid          (tok_a_valid),
    .tok_b_valid          (tok_b_valid),
    .tok_o_valid          (tok_o_valid),
    .cmd_start            (cmd_start),
    .a_nan_count          (a_nan_count),
    .b_nan_count          (b_nan_count),
    .a_subnormal_count    (a_subnormal_count),
    .b_subnormal_count    (b_subnormal_count),
    .entry_nan_count      (run_entry.nan_count),
    .entry_subnormal_count(run_entry.subnormal_count)
);

`default_nettype wire
