// ============================================================================
// cmx_regfile_model.sv : simulation model of the 1R1W register files
// ============================================================================
module cmx_regfile_model #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits  = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(Words)-1:0] raddr_in,
    output logic [         Bits-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(Words)-1:0] waddr_in,
    input  logic [         Bits-1:0] wdata_in,
    input  logic [         Bits-1:0] wmask_in
);

  // A word that was never written reads as X, which Verilator turns into
  // random bits under its x-initial setting.
  logic [Bits-1:0] mem[Words];

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  // The liberty view promises the output only in the cycle after a read, and
  // gives no result for a read of the word written on the same edge. The
  // model returns X in both other cases, so a user that relies on a held
  // word fails in simulation.
  always_ff @(posedge rclk) begin
    if (!ren_in) rdata_out <= 'x;
    else if (wen_in && waddr_in == raddr_in) rdata_out <= 'x;
    else rdata_out <= mem[raddr_in];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (Words >= 2 && (Words & (Words - 1)) == 0)
    else $fatal(1, "cmx_regfile_model: Words must be a power of two");
`endif

endmodule
