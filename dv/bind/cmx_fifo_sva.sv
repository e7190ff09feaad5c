// ============================================================================
// cmx_fifo_sva.sv : cmx_fifo order and occupancy checker
// ============================================================================
`default_nettype none

module cmx_fifo_sva #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic                        push_valid,
    input logic                        push_ready,
    input data_t                       push_data,
    input logic                        pop_valid,
    input logic                        pop_ready,
    input data_t                       pop_data,
    input logic  [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // --------------------------------------------------------------------------
  // Reference queue
  // --------------------------------------------------------------------------
  data_t                        model      [Depth];
  int unsigned                  model_head;
  int unsigned                  model_tail;
  logic        [CountWidth-1:0] model_fill;
  logic                         do_push;
  logic                         do_pop;

  assign do_push = push_valid && push_ready;
  assign do_pop  = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head <= 0;
      model_tail <= 0;
      model_fill <= '0;
    end else if (flush) begin
      model_head <= 0;
      model_tail <= 0;
      model_fill <= '0;
    end else begin
      if (do_push) model_tail <= (model_tail + 1) % Depth;
      if (do_pop) model_head <= (model_head + 1) % Depth;
      model_fill <= model_fill + CountWidth'(do_push) - CountWidth'(do_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !flush && do_push) model[model_tail] <= push_data;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data == model[model_head])
  else $error("cmx_fifo_sva: head is not the oldest entry pushed");

  assert property (@(posedge clk) disable iff (!rst_n) count == model_fill)
  else $error("cmx_fifo_sva: entry lost or repeated");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid == (model_fill != '0) && push_ready == (model_fill != CountWidth'(Depth)))
  else $error("cmx_fifo_sva: valid or ready disagrees with the occupancy");

endmodule

bind cmx_fifo cmx_fifo_sva #(
    .data_t(data_t),
    .Depth (Depth)
) u_fifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

`default_nettype wire
