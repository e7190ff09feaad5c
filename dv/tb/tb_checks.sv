// ============================================================================
// tb_checks.sv : scratchpad and AXI4-Lite port assertions
// ============================================================================
module tb_checks
  import cmx_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input cmx_axil_req_t axil_req,
    input cmx_axil_rsp_t axil_rsp,
    input logic          rd_a_req_valid,
    input logic          rd_a_req_ready,
    input cmx_rd_req_t   rd_a_req,
    input logic          rd_b_req_valid,
    input logic          rd_b_req_ready,
    input cmx_rd_req_t   rd_b_req,
    input logic          wr_req_valid,
    input logic          wr_req_ready,
    input cmx_wr_req_t   wr_req
);

  // ==========================================================================
  // Scratchpad requests
  // ==========================================================================
  a_rd_a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_a_req_valid && !rd_a_req_ready |=> rd_a_req_valid && $stable(
      rd_a_req
  ))
  else $error("read port A request withdrawn or changed before it was accepted");

  a_rd_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_b_req_valid && !rd_b_req_ready |=> rd_b_req_valid && $stable(
      rd_b_req
  ))
  else $error("read port B request withdrawn or changed before it was accepted");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ))
  else $error("write request withdrawn or changed before it was accepted");

  a_wr_strb :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> wr_req.strb != '0)
  else $error("write presented with an empty strobe");

  // ==========================================================================
  // AXI4-Lite responses
  // ==========================================================================
  a_aw_w_together :
  assert property (@(posedge clk) disable iff (!rst_n) axil_rsp.aw_ready == axil_rsp.w_ready)
  else $error("aw_ready and w_ready differ");

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_req.aw_valid && axil_rsp.aw_ready |-> !axil_rsp.b_valid)
  else $error("B response in the cycle its write was taken");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_req.ar_valid && axil_rsp.ar_ready |-> !axil_rsp.r_valid)
  else $error("R response in the cycle its read was taken");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.b_valid && !axil_req.b_ready |=> axil_rsp.b_valid && $stable(
      axil_rsp.b_resp
  ))
  else $error("B response dropped before it was accepted");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.r_valid && !axil_req.r_ready |=>
      axil_rsp.r_valid && $stable(
      axil_rsp.r_data
  ) && $stable(
      axil_rsp.r_resp
  ))
  else $error("R response dropped before it was accepted");

  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.b_valid |-> axil_rsp.b_resp inside {AxiRespOkay, AxiRespSlvErr})
  else $error("B response code is neither OKAY nor SLVERR");

  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.r_valid |-> axil_rsp.r_resp inside {AxiRespOkay, AxiRespSlvErr})
  else $error("R response code is neither OKAY nor SLVERR");

endmodule
