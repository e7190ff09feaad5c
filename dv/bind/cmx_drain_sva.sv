// ============================================================================
// cmx_drain_sva.sv : shadow ownership checker for the PE array
// ============================================================================
module cmx_drain_sva #(
    parameter int unsigned Dim = 32
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush_any,
    input logic [Dim*Dim-1:0] capture,
    input logic [    Dim-1:0] shift_row,
    input logic               shift_bottom,
    input logic               push_ready
);

  // --------------------------------------------------------------------------
  // Live shadows
  // --------------------------------------------------------------------------
  // A shadow is live from its capture until its value has moved on into the
  // PE below or out of the bottom row.
  logic [Dim*Dim-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (flush_any) begin
      live_q <= '0;
    end else begin
      for (int row = 0; row < Dim; row++) begin
        for (int col = 0; col < Dim; col++) begin
          if (capture[row*Dim+col]) live_q[row*Dim+col] <= 1'b1;
          else if (shift_row[row])
            live_q[row*Dim+col] <= (row == 0) ? 1'b0 : live_q[(row-1)*Dim+col];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  for (genvar row = 0; row < Dim; row++) begin : g_row
    assert property (@(posedge clk) disable iff (!rst_n || flush_any)
        (capture[row*Dim+:Dim] & (live_q[row*Dim+:Dim] | {Dim{shift_row[row]}})) == '0)
    else $error("cmx_drain_sva: capture over a shadow still draining in row %0d", row);
  end

  assert property (@(posedge clk) disable iff (!rst_n) shift_bottom |-> push_ready)
  else $error("cmx_drain_sva: drained row lost at a full drain FIFO");

endmodule

bind cmx_pe_array cmx_drain_sva #(
    .Dim(Cfg.dim)
) u_drain_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_any   (flush_any),
    .capture     (capture_flat),
    .shift_row   (shift_row_q),
    .shift_bottom(shift_q),
    .push_ready  (push_ready)
);
