// ============================================================================
// cmx_ram_fifo.sv : first-word-fall-through FIFO on a 1R1W RAM
// ============================================================================
module cmx_ram_fifo #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        push_valid,
    output logic                        push_ready,
    input  data_t                       push_data,
    output logic                        pop_valid,
    input  logic                        pop_ready,
    output data_t                       pop_data,
    output logic                        empty,
    output logic                        full,
    output logic  [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [1:0] StageDepth = 2'd2;

  logic  [  PtrWidth-1:0] wr_ptr;
  logic  [  PtrWidth-1:0] rd_ptr;
  logic  [CountWidth-1:0] ram_fill;
  logic                   read_pending;
  logic  [CountWidth-1:0] fill;
  logic  [           1:0] stage_fill;
  data_t                  stage_head;
  data_t                  stage_next;

  logic                   do_push;
  logic                   do_pop;
  logic  [           1:0] stage_kept;
  logic                   bypass;
  logic                   ram_write;
  logic                   ram_read;
  logic  [           1:0] stage_slot;
  logic  [           1:0] stage_fill_next;
  data_t                  ram_data;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  assign push_ready      = (fill != CountWidth'(Depth));
  assign pop_valid       = (stage_fill != '0);
  assign pop_data        = stage_head;
  assign empty           = (fill == '0);
  assign full            = !push_ready;
  assign count           = fill;

  assign do_push         = push_valid && push_ready;
  assign do_pop          = pop_valid && pop_ready;

  // --------------------------------------------------------------------------
  // Routing
  // --------------------------------------------------------------------------
  // A push skips the RAM when every older entry is in the output stage or
  // arriving from the RAM, so an empty FIFO shows a row one cycle after its
  // push. A RAM read is issued only when the stage can take the word a cycle
  // later.
  assign stage_kept      = stage_fill - 2'(do_pop);
  assign stage_slot      = stage_kept + 2'(read_pending);
  assign bypass          = do_push && ram_fill == '0 && stage_slot < StageDepth;
  assign ram_write       = do_push && !bypass && !flush;
  assign stage_fill_next = stage_slot + 2'(bypass);
  assign ram_read        = ram_fill != '0 && stage_fill_next < StageDepth && !flush;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    if (ptr == PtrWidth'(Depth - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Pointers and fill levels
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      ram_fill     <= '0;
      read_pending <= 1'b0;
      fill         <= '0;
      stage_fill   <= '0;
    end else if (flush) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      ram_fill     <= '0;
      read_pending <= 1'b0;
      fill         <= '0;
      stage_fill   <= '0;
    end else begin
      if (ram_write) wr_ptr <= next_ptr(wr_ptr);
      if (ram_read) rd_ptr <= next_ptr(rd_ptr);
      if (ram_write && !ram_read) ram_fill <= ram_fill + 1'b1;
      else if (!ram_write && ram_read) ram_fill <= ram_fill - 1'b1;
      read_pending <= ram_read;
      if (do_push && !do_pop) fill <= fill + 1'b1;
      else if (!do_push && do_pop) fill <= fill - 1'b1;
      stage_fill <= stage_fill_next;
    end
  end

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (do_pop) stage_head <= stage_next;
    if (read_pending) begin
      if (stage_kept == '0) stage_head <= ram_data;
      else stage_next <= ram_data;
    end
    if (bypass) begin
      if (stage_slot == '0) stage_head <= push_data;
      else stage_next <= push_data;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  cmx_ram_1r1w #(
      .data_t(data_t),
      .Words (Depth)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr),
      .wr_data(push_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_data)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (Depth >= 2 && (Depth & (Depth - 1)) == 0)
    else $fatal(1, "cmx_ram_fifo: Depth must be a power of two");

  assert property (@(posedge clk) disable iff (!rst_n) fill <= CountWidth'(Depth))
  else $error("cmx_ram_fifo: fill above depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      fill == ram_fill + CountWidth'(read_pending) + CountWidth'(stage_fill))
  else $error("cmx_ram_fifo: entries lost or duplicated between RAM and stage");

  assert property (@(posedge clk) disable iff (!rst_n) stage_fill + 2'(read_pending) <= StageDepth)
  else $error("cmx_ram_fifo: RAM word arrives at a full output stage");

  assert property (@(posedge clk) disable iff (!rst_n) !(do_pop && empty))
  else $error("cmx_ram_fifo: pop from empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) fill != '0 |-> pop_valid)
  else $error("cmx_ram_fifo: entries held but none presented");

  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !push_ready && !flush |=> push_valid)
  else $error("cmx_ram_fifo: push withdrawn while full");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready && !flush |=> pop_valid && $stable(
      pop_data
  ))
  else $error("cmx_ram_fifo: head withdrawn or changed before it was popped");

  // Order check against a flop copy of every entry pushed
  data_t                shadow    [Depth];
  logic  [PtrWidth-1:0] shadow_wr;
  logic  [PtrWidth-1:0] shadow_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr <= '0;
      shadow_rd <= '0;
    end else if (flush) begin
      shadow_wr <= '0;
      shadow_rd <= '0;
    end else begin
      if (do_push) shadow_wr <= next_ptr(shadow_wr);
      if (do_pop) shadow_rd <= next_ptr(shadow_rd);
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) shadow[shadow_wr] <= push_data;
  end

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data == shadow[shadow_rd])
  else $error("cmx_ram_fifo: entry out of order or corrupted");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !pop_valid)
  else $error("cmx_ram_fifo: entry presented during reset");
`endif

endmodule
