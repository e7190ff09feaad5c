// ============================================================================
// tb_spad_wr.sv : scratchpad write port model
// ============================================================================
module tb_spad_wr
  import cmx_pkg::*;
  import tb_common_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // settings
    input  int unsigned stall_pct,
    input  logic        hold,
    input  int unsigned limit,
    // port
    input  logic        req_valid,
    output logic        req_ready,
    input  cmx_wr_req_t req,
    // statistics
    output int unsigned accepted
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready <= 1'b0;
      accepted  <= 0;
    end else begin
      if (req_valid && req_ready) begin
        cmx_spad_write(int'(req.addr), req.data, req.strb);
        accepted <= accepted + 1;
      end

      if (hold || accepted + 32'(req_valid && req_ready) >= limit) req_ready <= 1'b0;
      else if (stall_pct != 0 && $urandom_range(99, 0) < stall_pct) req_ready <= 1'b0;
      else req_ready <= 1'b1;
    end
  end

endmodule
