// ============================================================================
// fv_cmx_rd_mux.sv : cmx_rd_mux routing and order proof harness
// ============================================================================
module fv_cmx_rd_mux #(
    parameter int unsigned MaxOutstanding = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] req_valid,
    input logic       port_req_ready,
    input logic       port_rsp_valid,
    input logic       port_rsp_err
);

  localparam int unsigned NumReq = 2;
  localparam int unsigned SeqWidth = 3;
  localparam int unsigned TagWidth = SeqWidth + 1;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned PtrWidth = $clog2(QueueDepth);
  localparam int unsigned OpenWidth = $clog2(MaxOutstanding + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef struct packed {tag_t addr;} req_t;
  typedef struct packed {
    logic err;
    tag_t data;
  } rsp_t;

  // A tag is the requester index above its own request count
  req_t [NumReq-1:0]               req;
  logic [NumReq-1:0]               req_ready;
  logic [NumReq-1:0]               rsp_valid;
  rsp_t                            rsp;
  logic                            port_req_valid;
  req_t                            port_req;
  rsp_t                            port_rsp;
  logic                            idle;
  logic [NumReq-1:0][SeqWidth-1:0] issue_count;

  for (genvar i = 0; i < NumReq; i++) begin : g_req
    assign req[i].addr = {1'(i), issue_count[i]};
  end

  cmx_rd_mux #(
      .NumReq        (NumReq),
      .MaxOutstanding(MaxOutstanding),
      .rd_req_t      (req_t),
      .rd_rsp_t      (rsp_t)
  ) u_dut (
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
      .idle          (idle)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // ==========================================================================
  // Accepted reads in order
  // ==========================================================================
  tag_t [QueueDepth-1:0] issue_queue;
  ptr_t issue_wr;
  ptr_t port_ptr;
  ptr_t answer_ptr;
  logic accept;
  tag_t accept_tag;

  assign accept     = |(req_valid & req_ready);
  assign accept_tag = req_ready[0] ? req[0].addr : req[1].addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count <= '0;
      issue_wr    <= '0;
      port_ptr    <= '0;
      answer_ptr  <= '0;
    end else begin
      for (int i = 0; i < NumReq; i++) begin
        if (req_valid[i] && req_ready[i]) issue_count[i] <= issue_count[i] + 1'b1;
      end
      if (accept) issue_wr <= issue_wr + 1'b1;
      if (port_req_valid && port_req_ready) port_ptr <= port_ptr + 1'b1;
      if (rsp_valid != '0) answer_ptr <= answer_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) issue_queue[issue_wr] <= accept_tag;
  end

  // ==========================================================================
  // Port model
  // ==========================================================================
  // The port answers its accepted reads in order, one each, no earlier than
  // the cycle after it took them, and echoes the tag as data. It may also
  // raise a response with no read open, which must be dropped.
  tag_t [QueueDepth-1:0] port_queue;
  ptr_t port_wr;
  ptr_t port_rd;
  rsp_t expect_rsp_q;
  logic expect_valid_q;
  logic port_answer;

  assign port_answer   = port_rsp_valid && port_rd != port_wr;

  assign port_rsp.data = port_queue[port_rd];
  assign port_rsp.err  = port_rsp_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wr        <= '0;
      port_rd        <= '0;
      expect_valid_q <= 1'b0;
    end else begin
      if (port_req_valid && port_req_ready) port_wr <= port_wr + 1'b1;
      if (port_answer) port_rd <= port_rd + 1'b1;
      expect_valid_q <= port_answer;
    end
  end

  always_ff @(posedge clk) begin
    if (port_req_valid && port_req_ready) port_queue[port_wr] <= port_req.addr;
    if (port_answer) expect_rsp_q <= port_rsp;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  ptr_t open_reads;
  ptr_t port_open;
  tag_t answer_tag;
  tag_t port_tag;

  assign open_reads = issue_wr - answer_ptr;
  assign port_open  = port_wr - port_rd;
  assign answer_tag = issue_queue[answer_ptr];
  assign port_tag   = issue_queue[port_ptr];

  // Requests reach the port in acceptance order, each once
  assert property (@(posedge clk) !rst_n || !port_req_valid ||
                   (port_ptr != issue_wr && port_req.addr == port_tag));

  // Every port response goes, in order, to the requester that issued it
  assert property (@(posedge clk) !rst_n || (rsp_valid != '0) == expect_valid_q);
  assert property (@(posedge clk) !rst_n || rsp_valid == '0 ||
                   (rsp_valid == (NumReq'(1) << answer_tag[TagWidth-1]) &&
                    rsp == expect_rsp_q && rsp.data == answer_tag && answer_ptr != issue_wr));

  // Counts stay in range
  assert property (@(posedge clk) !rst_n || u_dut.open_count <= OpenWidth'(MaxOutstanding));
  assert property (@(posedge clk) !rst_n || 32'(port_open) <= MaxOutstanding);
  assert property (@(posedge clk) !rst_n || 32'(open_reads) <= MaxOutstanding + 2);
  assert property (@(posedge clk) !rst_n || !idle || open_reads == '0);

endmodule
