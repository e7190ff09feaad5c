// ============================================================================
// cmx_drain_sva.sv : shadow ownership checker for the PE array
// ============================================================================
`default_nettype none

module cmx_drain_sva #(
    parameter int unsigned Dim       = 32,
    parameter int unsigned GroupSize = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush_any,
    input logic capture    [Dim][          Dim],
    input logic shift_group[Dim][Dim/GroupSize],
    input logic push_valid,
    input logic push_ready
);

  // --------------------------------------------------------------------------
  // Live shadows
  // --------------------------------------------------------------------------
  // A shadow is live from its capture until its value has moved on into the
  // PE below or out of the bottom row.
  logic [Dim-1:0][Dim-1:0] live_q;
  logic [Dim-1:0][Dim-1:0] capture_now;
  logic [Dim-1:0][Dim-1:0] shift_now;

  always_comb begin
    for (int row = 0; row < Dim; row++) begin
      for (int col = 0; col < Dim; col++) begin
        capture_now[row][col] = capture[row][col];
        shift_now[row][col]   = shift_group[row][col/GroupSize];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (flush_any) begin
      live_q <= '0;
    end else begin
      for (int row = 0; row < Dim; row++) begin
        for (int col = 0; col < Dim; col++) begin
          if (capture_now[row][col]) live_q[row][col] <= 1'b1;
          else if (shift_now[row][col]) live_q[row][col] <= (row == 0) ? 1'b0 : live_q[row-1][col];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  for (genvar row = 0; row < Dim; row++) begin : g_row
    assert property (@(posedge clk) disable iff (!rst_n || flush_any)
        (capture_now[row] & (live_q[row] | shift_now[row])) == '0)
    else $error("cmx_drain_sva: capture over a shadow still draining in row %0d", row);
  end

  assert property (@(posedge clk) disable iff (!rst_n || flush_any)
      push_valid |-> live_q[Dim-1] == '1 && push_ready)
  else $error("cmx_drain_sva: drained row not captured or lost at a full drain FIFO");

endmodule

bind cmx_pe_array cmx_drain_sva #(
    .Dim(Cfg.dim)
) u_drain_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush_any  (flush_any),
    .capture    (capture),
    .shift_group(shift_group),
    .push_valid (push_valid),
    .push_ready (push_ready)
);

`default_nettype wire
