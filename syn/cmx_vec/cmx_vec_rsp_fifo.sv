// ============================================================================
// cmx_vec_rsp_fifo.sv : layout top of a vector read response FIFO
// ============================================================================
// The flow's slang front end ignores a type given by VERILOG_TOP_PARAMS, so
// the response FIFO is laid out through this top with the types and depth
// that cmx_vec_top gives it.
module cmx_vec_rsp_fifo
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter int unsigned Depth = CmxVecCfgDefault.rsp_depth
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                              push_valid,
    output logic                              push_ready,
    input  cmx_rd_rsp_t                       push_data,
    output logic                              pop_valid,
    input  logic                              pop_ready,
    output cmx_rd_rsp_t                       pop_data,
    output logic                              empty,
    output logic                              full,
    output logic        [$clog2(Depth+1)-1:0] count
);

  cmx_ram_fifo #(
      .data_t(cmx_rd_rsp_t),
      .Depth (Depth)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .empty     (empty),
      .full      (full),
      .count     (count)
  );

endmodule
