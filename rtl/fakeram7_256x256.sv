// ============================================================================
// fakeram7_256x256.sv : simulation model of the ASAP7 256 x 256 RAM
// ============================================================================
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  // The synthesis flow stops on a localparam in this module, which stands in
  // for the macro there, so the word count is written out below.
  // A word that was never written reads as X, which Verilator turns into
  // random bits under its x-initial setting.
  logic [255:0] mem[256];

  // --------------------------------------------------------------------------
  // Port
  // --------------------------------------------------------------------------
  // The liberty view times rd_out from the clock edge of a read only. The
  // model returns X after a write or an idle cycle, so a user that relies on
  // a held word fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
