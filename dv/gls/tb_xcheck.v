// ============================================================================
// tb_xcheck.v : netlist control outputs after reset from X
// ============================================================================
`timescale 1ns / 1ps

// Both blocks have the same ports, so one bench checks either netlist
`ifndef XCHECK_TOP
`define XCHECK_TOP cmx_top
`endif

module tb_xcheck;

  // ==========================================================================
  // Port widths and fields
  // ==========================================================================
  localparam AxilReqWidth = 71;
  localparam AxilRspWidth = 41;
  localparam RdReqWidth   = 16;
  localparam RdRspWidth   = 257;
  localparam WrReqWidth   = 304;

  localparam ArAddrLsb    = 5;
  localparam ArValidBit   = 1;
  localparam RReadyBit    = 0;
  localparam RValidBit    = 0;

  localparam ResetCycles  = 4;
  localparam CheckCycles  = 64;
  localparam ReadCycle    = 8;

  reg                     clk;
  reg                     rst_n;
  reg  [AxilReqWidth-1:0] axil_req;
  wire [AxilRspWidth-1:0] axil_rsp;
  wire                    irq;
  wire                    rd_a_req_valid;
  wire [  RdReqWidth-1:0] rd_a_req;
  wire                    rd_b_req_valid;
  wire [  RdReqWidth-1:0] rd_b_req;
  wire                    wr_req_valid;
  wire [  WrReqWidth-1:0] wr_req;

  // aw_ready, w_ready, b_resp, b_valid, ar_ready, r_resp, r_valid
  wire [12:0] control = {
    irq,
    rd_a_req_valid,
    rd_b_req_valid,
    wr_req_valid,
    axil_rsp[40:35],
    axil_rsp[2:0]
  };

  // ==========================================================================
  // Netlist
  // ==========================================================================
  `XCHECK_TOP dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .axil_req      (axil_req),
      .axil_rsp      (axil_rsp),
      .irq           (irq),
      .rd_a_req_valid(rd_a_req_valid),
      .rd_a_req_ready(1'b1),
      .rd_a_req      (rd_a_req),
      .rd_a_rsp_valid(1'b0),
      .rd_a_rsp      ({RdRspWidth{1'b0}}),
      .rd_b_req_valid(rd_b_req_valid),
      .rd_b_req_ready(1'b1),
      .rd_b_req      (rd_b_req),
      .rd_b_rsp_valid(1'b0),
      .rd_b_rsp      ({RdRspWidth{1'b0}}),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (1'b1),
      .wr_req        (wr_req)
  );

  // ==========================================================================
  // Clock and stimulus
  // ==========================================================================
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  integer cycle;
  integer unknown_cycles;
  integer reads_done;

  // Every flop and macro output starts at X. Inputs are known from time 0.
  initial begin
    rst_n          = 1'b0;
    axil_req       = {AxilReqWidth{1'b0}};
    unknown_cycles = 0;
    reads_done     = 0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    // The engine leaves reset on the second edge after rst_n rises
    repeat (2) @(posedge clk);

    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        $display("FAIL cycle %0d after reset: control outputs %b", cycle, control);
      end

      // one register read from offset 0
      if (cycle == ReadCycle) begin
        axil_req[ArAddrLsb+:12]   = 12'h000;
        axil_req[ArValidBit]      = 1'b1;
        axil_req[RReadyBit]       = 1'b1;
      end
      // Holding ar_valid until the response may issue a second read, which is harmless here
      if (axil_rsp[RValidBit] === 1'b1) begin
        reads_done = reads_done + 1;
        axil_req[ArValidBit] = 1'b0;
      end
    end

    if (reads_done == 0) $display("FAIL the register read got no response");
    else if (unknown_cycles == 0)
      $display("PASS xcheck: control outputs known for %0d cycles after reset", CheckCycles);
    $finish;
  end

endmodule
