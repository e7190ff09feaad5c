// ============================================================================
// cmx_reset_sync.sv : asynchronous assert, synchronous release
// ============================================================================
module cmx_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  logic [Stages-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain <= '0;
    else chain <= {chain[Stages-2:0], 1'b1};
  end

  assign rst_n_sync = chain[Stages-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial assert (Stages >= 2)
  else $fatal(1, "cmx_reset_sync: at least two stages");

  assert property (@(posedge clk) !rst_n |-> !rst_n_sync)
  else $error("cmx_reset_sync: released during reset");
`endif

endmodule
