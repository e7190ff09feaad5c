// ============================================================================
// cmx_fifo.sv : synchronous flop FIFO with flush
// ============================================================================
module cmx_fifo #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push_valid,
    output logic push_ready,
    input data_t push_data,
    output logic pop_valid,
    input logic pop_ready,
    output data_t pop_data,
    output logic empty,
    output logic full,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  data_t                  mem     [Depth];
  logic  [  PtrWidth-1:0] wr_ptr;
  logic  [  PtrWidth-1:0] rd_ptr;
  logic  [CountWidth-1:0] fill;
  logic                   do_push;
  logic                   do_pop;

  assign push_ready = (fill != CountWidth'(Depth));
  assign pop_valid  = (fill != '0);
  assign pop_data   = mem[rd_ptr];
  assign empty      = (fill == '0);
  assign full       = !push_ready;
  assign count      = fill;

  assign do_push    = push_valid && push_ready;
  assign do_pop     = pop_valid && pop_ready;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    if (ptr == PtrWidth'(Depth - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Pointers and fill level
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fill   <= '0;
    end else if (flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fill   <= '0;
    end else begin
      if (do_push) wr_ptr <= next_ptr(wr_ptr);
      if (do_pop) rd_ptr <= next_ptr(rd_ptr);
      if (do_push && !do_pop) fill <= fill + 1'b1;
      else if (!do_push && do_pop) fill <= fill - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (do_push) mem[wr_ptr] <= push_data;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (Depth >= 1)
    else $fatal(1, "cmx_fifo: Depth must be at least 1");

  assert property (@(posedge clk) disable iff (!rst_n) fill <= CountWidth'(Depth))
  else $error("cmx_fifo: fill above depth");

  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready && !flush |=> push_valid)
  else $error("cmx_fifo: push withdrawn while full");

  assert property (@(posedge clk) disable iff (!rst_n) !(do_pop && empty))
  else $error("cmx_fifo: pop from empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready && !flush |=> pop_valid && $stable(
      pop_data
  ))
  else $error("cmx_fifo: head withdrawn or changed before it was popped");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !pop_valid)
  else $error("cmx_fifo: entry presented during reset");
`endif

endmodule
