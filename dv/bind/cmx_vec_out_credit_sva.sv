// ============================================================================
// cmx_vec_out_credit_sva.sv : output buffer credit checker
// ============================================================================
`default_nettype none

module cmx_vec_out_credit_sva #(
    parameter int unsigned Depth    = 32,
    parameter int unsigned OccWidth = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                slice_valid,
    input logic                emit_allow,
    input logic                buffer_push,
    input logic                buffer_push_ready,
    input logic                oslice_valid,
    input logic                oslice_ready,
    input logic [OccWidth-1:0] credits_held
);

  localparam int unsigned CountWidth = OccWidth + 2;

  typedef logic [CountWidth-1:0] count_t;

  // --------------------------------------------------------------------------
  // Reference count
  // --------------------------------------------------------------------------
  // Slices issued by unpack B and not yet taken by the writer
  count_t slices_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slices_held <= '0;
    end else if (flush) begin
      slices_held <= '0;
    end else begin
      slices_held <= slices_held + count_t'(slice_valid) - count_t'(oslice_valid && oslice_ready);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_valid |-> slices_held < count_t'(Depth))
  else $error("cmx_vec_out_credit_sva: slice issued without an output credit");

  assert property (@(posedge clk) disable iff (!rst_n) slices_held <= count_t'(Depth))
  else $error("cmx_vec_out_credit_sva: more slices held than the buffer depth");

  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> buffer_push_ready)
  else $error("cmx_vec_out_credit_sva: lane result pushed into a full output buffer");

  assert property (@(posedge clk) disable iff (!rst_n) oslice_valid |-> slices_held != '0)
  else $error("cmx_vec_out_credit_sva: output slice that was never issued");

  assert property (@(posedge clk) disable iff (!rst_n) count_t'(credits_held) == slices_held)
  else $error("cmx_vec_out_credit_sva: credit count differs from the slices held");

  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> credits_held == '0 && emit_allow && !oslice_valid)
  else $error("cmx_vec_out_credit_sva: credits not returned by the flush");

endmodule

bind cmx_vec_out cmx_vec_out_credit_sva #(
    .Depth   (Depth),
    .OccWidth(OccWidth)
) u_out_credit_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .slice_valid      (slice_valid),
    .emit_allow       (emit_allow),
    .buffer_push      (buffer_push),
    .buffer_push_ready(buffer_push_ready),
    .oslice_valid     (oslice_valid),
    .oslice_ready     (oslice_ready),
    .credits_held     (held_q)
);

`default_nettype wire
