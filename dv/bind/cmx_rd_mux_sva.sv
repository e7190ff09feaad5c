// ============================================================================
// cmx_rd_mux_sva.sv : cmx_rd_mux routing and order checker
// ============================================================================
`default_nettype none

module cmx_rd_mux_sva #(
    parameter int unsigned NumReq         = 2,
    parameter int unsigned MaxOutstanding = 32,
    parameter type         rd_req_t       = logic,
    parameter type         rd_rsp_t       = logic
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic    [                  NumReq-1:0] req_valid,
    input logic    [                  NumReq-1:0] req_ready,
    input rd_req_t [                  NumReq-1:0] req,
    input logic    [                  NumReq-1:0] rsp_valid,
    input rd_rsp_t                                rsp,
    input logic                                   port_req_valid,
    input logic                                   port_req_ready,
    input rd_req_t                                port_req,
    input logic                                   port_rsp_valid,
    input rd_rsp_t                                port_rsp,
    input logic                                   idle,
    input logic    [$clog2(MaxOutstanding+1)-1:0] open_count
);

  localparam int unsigned QueueDepth = MaxOutstanding + 4;
  localparam int unsigned OpenWidth = $clog2(MaxOutstanding + 1);

  // --------------------------------------------------------------------------
  // Accepted reads in order
  // --------------------------------------------------------------------------
  rd_req_t                  issue_req    [QueueDepth];
  int unsigned              issue_from   [QueueDepth];
  int unsigned              issue_wr;
  int unsigned              port_ptr;
  int unsigned              answer_ptr;
  int unsigned              open_reads;
  int unsigned              port_open;
  int unsigned              grant;
  logic                     accept;
  logic                     answer;
  logic                     rsp_seen_q;
  rd_rsp_t                  rsp_expect_q;
  logic        [NumReq-1:0] rsp_route;

  assign accept = |(req_valid & req_ready);

  // A response with no read open on the port answers nothing
  assign answer = port_rsp_valid && port_open != 0;

  always_comb begin
    grant = 0;
    for (int i = NumReq - 1; i >= 0; i--) if (req_ready[i]) grant = i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_wr   <= 0;
      port_ptr   <= 0;
      answer_ptr <= 0;
      open_reads <= 0;
      port_open  <= 0;
      rsp_seen_q <= 1'b0;
    end else begin
      if (accept) issue_wr <= (issue_wr + 1) % QueueDepth;
      if (port_req_valid && port_req_ready) port_ptr <= (port_ptr + 1) % QueueDepth;
      if (rsp_valid != '0) answer_ptr <= (answer_ptr + 1) % QueueDepth;
      open_reads <= open_reads + 32'(accept) - 32'(rsp_valid != '0);
      port_open  <= port_open + 32'(port_req_valid && port_req_ready) - 32'(answer);
      rsp_seen_q <= answer;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      issue_req[issue_wr]  <= req[grant];
      issue_from[issue_wr] <= grant;
    end
    if (answer) rsp_expect_q <= port_rsp;
  end

  always_comb begin
    rsp_route = '0;
    rsp_route[issue_from[answer_ptr]] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      port_req_valid |-> port_ptr != issue_wr && port_req == issue_req[port_ptr])
  else $error("cmx_rd_mux_sva: port request out of acceptance order");

  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid != '0) == rsp_seen_q)
  else $error("cmx_rd_mux_sva: port response lost or invented");

  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid != '0 |-> open_reads != 0 && rsp_valid == rsp_route && rsp == rsp_expect_q)
  else $error("cmx_rd_mux_sva: response routed to the wrong requester");

  assert property (@(posedge clk) disable iff (!rst_n)
      open_count <= OpenWidth'(MaxOutstanding) && port_open <= MaxOutstanding &&
      open_reads <= MaxOutstanding + 2)
  else $error("cmx_rd_mux_sva: open reads out of range");

  assert property (@(posedge clk) disable iff (!rst_n) idle |-> open_reads == 0)
  else $error("cmx_rd_mux_sva: idle with a read open");

endmodule

bind cmx_rd_mux cmx_rd_mux_sva #(
    .NumReq        (NumReq),
    .MaxOutstanding(MaxOutstanding),
    .rd_req_t      (rd_req_t),
    .rd_rsp_t      (rd_rsp_t)
) u_rd_mux_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (req_valid),
    .req_ready     (req_ready),
    .req           (req),
    .rsp_valid     (rsp_valid),
    .rsp           (rsp),
    .port_req_valid(port_req_valid),
    .port_req_ready(port_req_ready),
    .port_req      (port_req),
    .port_rsp_valid(port_rsp_valid),
    .port_rsp      (port_rsp),
    .idle          (idle),
    .open_count    (open_count)
);

`default_nettype wire
