// ============================================================================
// cmx_abort_sva.sv : abort completion bound checker
// ============================================================================
`default_nettype none

module cmx_abort_sva #(
    parameter int unsigned AcceptStall = 8,
    parameter int unsigned ReadLatency = 32,
    parameter int unsigned AbortBound  = 300,
    parameter int unsigned MaxOpen     = 64
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic seq_aborting,
    input logic abort_done,
    input logic rd_a_req_valid,
    input logic rd_a_req_ready,
    input logic rd_a_rsp_valid,
    input logic rd_b_req_valid,
    input logic rd_b_req_ready,
    input logic rd_b_rsp_valid,
    input logic wr_req_valid,
    input logic wr_req_ready
);

  // --------------------------------------------------------------------------
  // Port timing since the abort
  // --------------------------------------------------------------------------
  // The bound holds only while every presented request is taken within
  // AcceptStall cycles and every read is answered within ReadLatency cycles,
  // so the check is dropped for an abort whose ports were slower.
  longint unsigned cycle;
  longint unsigned taken_a    [MaxOpen];
  longint unsigned taken_b    [MaxOpen];
  int unsigned     taken_a_wr;
  int unsigned     taken_a_rd;
  int unsigned     taken_b_wr;
  int unsigned     taken_b_rd;
  int unsigned     stall_a;
  int unsigned     stall_b;
  int unsigned     stall_w;
  logic            slow_q;
  logic            slow_now;
  logic            open_q;
  int unsigned     age_q;
  logic            abort_now;
  logic            aborting_q;

  // The sequencer reports ABORTING in the cycle the abort is taken, so a new
  // abort is one that meets a sequencer not aborting in the cycle before.
  assign abort_now = abort && !aborting_q;

  always_comb begin
    slow_now = stall_a >= AcceptStall || stall_b >= AcceptStall || stall_w >= AcceptStall;
    if (taken_a_rd != taken_a_wr && cycle - taken_a[taken_a_rd] > ReadLatency) slow_now = 1'b1;
    if (taken_b_rd != taken_b_wr && cycle - taken_b[taken_b_rd] > ReadLatency) slow_now = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle      <= 0;
      taken_a_wr <= 0;
      taken_a_rd <= 0;
      taken_b_wr <= 0;
      taken_b_rd <= 0;
      stall_a    <= 0;
      stall_b    <= 0;
      stall_w    <= 0;
      slow_q     <= 1'b0;
      open_q     <= 1'b0;
      age_q      <= 0;
      aborting_q <= 1'b0;
    end else begin
      cycle      <= cycle + 1;
      aborting_q <= seq_aborting;

      if (rd_a_req_valid && rd_a_req_ready) begin
        taken_a[taken_a_wr] <= cycle;
        taken_a_wr          <= (taken_a_wr + 1) % MaxOpen;
      end
      if (rd_a_rsp_valid) taken_a_rd <= (taken_a_rd + 1) % MaxOpen;
      if (rd_b_req_valid && rd_b_req_ready) begin
        taken_b[taken_b_wr] <= cycle;
        taken_b_wr          <= (taken_b_wr + 1) % MaxOpen;
      end
      if (rd_b_rsp_valid) taken_b_rd <= (taken_b_rd + 1) % MaxOpen;

      stall_a <= (rd_a_req_valid && !rd_a_req_ready) ? stall_a + 1 : 0;
      stall_b <= (rd_b_req_valid && !rd_b_req_ready) ? stall_b + 1 : 0;
      stall_w <= (wr_req_valid && !wr_req_ready) ? stall_w + 1 : 0;

      if (abort_done) begin
        open_q <= 1'b0;
        slow_q <= 1'b0;
      end else if (abort_now) begin
        open_q <= 1'b1;
        age_q  <= 1;
        slow_q <= slow_now;
      end else if (open_q) begin
        age_q  <= age_q + 1;
        slow_q <= slow_q || slow_now;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) open_q && !slow_q |-> age_q <= AbortBound)
  else $error("cmx_abort_sva: ABORT_DONE later than %0d cycles after the abort", AbortBound);

endmodule

bind cmx_top cmx_abort_sva u_abort_sva (
    .clk           (clk),
    .rst_n         (rst_n_sync),
    .abort         (abort),
    .seq_aborting  (seq_aborting),
    .abort_done    (abort_done),
    .rd_a_req_valid(rd_a_req_valid),
    .rd_a_req_ready(rd_a_req_ready),
    .rd_a_rsp_valid(rd_a_rsp_valid),
    .rd_b_req_valid(rd_b_req_valid),
    .rd_b_req_ready(rd_b_req_ready),
    .rd_b_rsp_valid(rd_b_rsp_valid),
    .wr_req_valid  (wr_req_valid),
    .wr_req_ready  (wr_req_ready)
);

`default_nettype wire
