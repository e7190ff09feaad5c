// ============================================================================
// fv_cmx_fifo.sv : cmx_fifo order and occupancy proof harness
// ============================================================================
module fv_cmx_fifo #(
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push_valid,
    input logic pop_ready
);

  localparam int unsigned TagWidth = 4;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [TagWidth-1:0] tag_t;

  logic                  push_ready;
  logic                  pop_valid;
  tag_t                  pop_data;
  logic                  empty;
  logic                  full;
  logic [CountWidth-1:0] count;
  tag_t                  push_tag;
  tag_t                  pop_tag;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // Each push carries the next sequence number, so a lost, repeated or
  // reordered entry shows up as a wrong tag at the output.
  cmx_fifo #(
      .data_t(tag_t),
      .Depth (Depth)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_tag),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .empty     (empty),
      .full      (full),
      .count     (count)
  );

  // ==========================================================================
  // Sequence counters
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_tag <= '0;
      pop_tag  <= '0;
    end else if (flush) begin
      push_tag <= '0;
      pop_tag  <= '0;
    end else begin
      if (push_valid && push_ready) push_tag <= push_tag + 1'b1;
      if (pop_valid && pop_ready) pop_tag <= pop_tag + 1'b1;
    end
  end

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  tag_t held;

  assign held = push_tag - pop_tag;

  assert property (@(posedge clk) !rst_n || !pop_valid || pop_data == pop_tag);
  assert property (@(posedge clk) !rst_n || held == TagWidth'(count));
  assert property (@(posedge clk) !rst_n || count <= CountWidth'(Depth));
  assert property (@(posedge clk) !rst_n || pop_valid == (count != '0));
  assert property (@(posedge clk) !rst_n || push_ready == (count != CountWidth'(Depth)));
  assert property (@(posedge clk) !rst_n || empty == !pop_valid && full == !push_ready);

  // Helper invariants: every held entry sits at its place in the ring
  always_comb begin
    if (rst_n) begin
      assert (u_dut.wr_ptr == PtrWidth'((u_dut.rd_ptr + u_dut.fill) % Depth));
      assert (int'(u_dut.rd_ptr) < Depth);
      for (int i = 0; i < Depth; i++) begin
        if (i < int'(u_dut.fill)) begin
          assert (u_dut.mem[(int'(u_dut.rd_ptr)+i)%Depth] == tag_t'(pop_tag + tag_t'(i)));
        end
      end
    end
  end

endmodule
