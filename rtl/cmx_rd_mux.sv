// ============================================================================
// cmx_rd_mux.sv : fixed-priority scratchpad read port sharing
// ============================================================================
module cmx_rd_mux #(
    parameter int unsigned NumReq         = 2,
    parameter int unsigned MaxOutstanding = 32,
    parameter type         rd_req_t       = cmx_pkg::cmx_rd_req_t,
    parameter type         rd_rsp_t       = cmx_pkg::cmx_rd_rsp_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic    [NumReq-1:0] req_valid,
    output logic    [NumReq-1:0] req_ready,
    input  rd_req_t [NumReq-1:0] req,
    output logic    [NumReq-1:0] rsp_valid,
    output rd_rsp_t              rsp,
    output logic                 port_req_valid,
    input  logic                 port_req_ready,
    output rd_req_t              port_req,
    input  logic                 port_rsp_valid,
    input  rd_rsp_t              port_rsp,
    output logic                 idle
);

  localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned OpenWidth = $clog2(MaxOutstanding + 1);

  logic    [   NumReq-1:0] grant;
  // With a single requester the index FIFO is not built and nothing reads this.
  // verilator lint_off UNUSEDSIGNAL
  logic    [ IdxWidth-1:0] grant_idx;
  // verilator lint_on UNUSEDSIGNAL
  rd_req_t                 grant_req;
  logic                    accept_open;
  logic                    accept;

  logic                    out_valid;
  rd_req_t                 out_req;
  logic                    skid_valid;
  rd_req_t                 skid_req;
  logic                    port_take;
  logic                    port_open;
  logic                    rsp_take;

  logic    [OpenWidth-1:0] open_count;
  logic    [ IdxWidth-1:0] rsp_idx;
  logic                    idx_push_ready;
  logic                    idx_pop_valid;
  logic    [   NumReq-1:0] rsp_valid_q;
  rd_rsp_t                 rsp_q;

  // --------------------------------------------------------------------------
  // Fixed-priority grant
  // --------------------------------------------------------------------------
  always_comb begin
    grant     = '0;
    grant_idx = '0;
    grant_req = req[0];
    for (int i = NumReq - 1; i >= 0; i--) begin
      if (req_valid[i]) begin
        grant     = '0;
        grant[i]  = 1'b1;
        grant_idx = IdxWidth'(i);
        grant_req = req[i];
      end
    end
  end

  // Acceptance uses registered state only, so no path runs from the port
  // ready back to the requesters.
  assign accept_open = !skid_valid && (open_count < OpenWidth'(MaxOutstanding));
  assign req_ready   = accept_open ? grant : '0;
  assign accept      = accept_open && (|req_valid);

  // --------------------------------------------------------------------------
  // Request register and skid
  // --------------------------------------------------------------------------
  assign port_take   = out_valid && port_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (skid_valid) begin
        if (port_take) begin
          out_valid  <= 1'b1;
          skid_valid <= 1'b0;
        end
      end else if (accept) begin
        if (!out_valid || port_take) out_valid <= 1'b1;
        else skid_valid <= 1'b1;
      end else if (port_take) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_valid) begin
      if (port_take) out_req <= skid_req;
    end else if (accept) begin
      if (!out_valid || port_take) out_req <= grant_req;
      else skid_req <= grant_req;
    end
  end

  assign port_req_valid = out_valid;
  assign port_req       = out_req;

  // --------------------------------------------------------------------------
  // Open read count
  // --------------------------------------------------------------------------
  // A response while no read is open on the port answers nothing and is
  // dropped, so a stray one cannot underflow the count and stop the port.
  assign port_open      = open_count > (OpenWidth'(out_valid) + OpenWidth'(skid_valid));
  assign rsp_take       = port_rsp_valid && port_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_count <= '0;
    else if (accept && !rsp_take) open_count <= open_count + 1'b1;
    else if (!accept && rsp_take) open_count <= open_count - 1'b1;
  end

  // --------------------------------------------------------------------------
  // Response routing
  // --------------------------------------------------------------------------
  if (NumReq > 1) begin : gen_route
    logic                 idx_empty;
    logic                 idx_full;
    logic [OpenWidth-1:0] idx_count;

    cmx_fifo #(
        .data_t(logic [IdxWidth-1:0]),
        .Depth (MaxOutstanding)
    ) u_idx_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (1'b0),
        .push_valid(accept),
        .push_ready(idx_push_ready),
        .push_data (grant_idx),
        .pop_valid (idx_pop_valid),
        .pop_ready (rsp_take),
        .pop_data  (rsp_idx),
        .empty     (idx_empty),
        .full      (idx_full),
        .count     (idx_count)
    );

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
        idx_count == open_count && idx_empty == (open_count == '0) &&
        idx_full == (open_count == OpenWidth'(MaxOutstanding)))
    else $error("cmx_rd_mux: index FIFO out of step with the open count");
`endif
  end else begin : gen_single
    assign idx_push_ready = 1'b1;
    assign idx_pop_valid  = (open_count != '0);
    assign rsp_idx        = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      for (int i = 0; i < NumReq; i++) begin
        rsp_valid_q[i] <= rsp_take && (rsp_idx == IdxWidth'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) rsp_q <= port_rsp;
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp       = rsp_q;

  // A response still in its output register counts as open.
  assign idle      = !out_valid && !skid_valid && (open_count == '0) && (rsp_valid_q == '0);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (NumReq >= 1 && MaxOutstanding >= 1)
    else $fatal(1, "cmx_rd_mux: NumReq and MaxOutstanding must be at least 1");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !port_req_valid && rsp_valid == '0)
  else $error("cmx_rd_mux: request or response during reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      port_req_valid && !port_req_ready |=> port_req_valid && $stable(
      port_req
  ))
  else $error("cmx_rd_mux: port request changed before acceptance");

  assert property (@(posedge clk) disable iff (!rst_n) open_count <= OpenWidth'(MaxOutstanding))
  else $error("cmx_rd_mux: open reads above the limit");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> idx_push_ready)
  else $error("cmx_rd_mux: index FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> idx_pop_valid)
  else $error("cmx_rd_mux: response index missing");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready))
  else $error("cmx_rd_mux: more than one requester granted");

  for (genvar i = 0; i < NumReq; i++) begin : gen_req_assert
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[i] |-> req_valid[i])
    else $error("cmx_rd_mux: ready without request");
  end
`endif

endmodule
