// ============================================================================
// cmx_vec_slots_sva.sv : statistics slot and FIFO checker
// ============================================================================
`default_nettype none

module cmx_vec_slots_sva #(
    parameter int unsigned SlotCountWidth = 7,
    parameter int unsigned Slots          = 64,
    parameter int unsigned CountWidth     = 17
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cmd_start,
    input logic                      flush,
    input logic                      running,
    input logic                      loop_done,
    input logic [    CountWidth-1:0] rows,
    input logic                      form_a,
    input logic                      stats_pop,
    input logic [SlotCountWidth-1:0] slots_used,
    input logic [SlotCountWidth-1:0] ready_rows,
    input logic                      err_pending,
    input logic                      push,
    input logic                      push_ready,
    input logic                      stats_valid,
    input logic [SlotCountWidth-1:0] fifo_count,
    input logic                      row_math_busy,
    input logic                      ready_valid
);

  // --------------------------------------------------------------------------
  // Slots taken and freed in the running command
  // --------------------------------------------------------------------------
  logic [CountWidth-1:0] formed_q;
  logic [CountWidth-1:0] popped_q;
  logic                  flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formed_q <= '0;
      popped_q <= '0;
      flush_q  <= 1'b0;
    end else begin
      flush_q <= flush;
      if (cmd_start || flush) begin
        formed_q <= '0;
        popped_q <= '0;
      end else begin
        formed_q <= formed_q + CountWidth'(form_a);
        popped_q <= popped_q + CountWidth'(stats_pop);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> CountWidth'(slots_used) == formed_q - popped_q)
  else $error("cmx_vec_slots_sva: slot count differs from rows formed less rows popped");

  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= SlotCountWidth'(Slots))
  else $error("cmx_vec_slots_sva: statistics slots overrun");

  assert property (@(posedge clk) disable iff (!rst_n)
      form_a |-> slots_used < SlotCountWidth'(Slots) && formed_q < rows)
  else $error("cmx_vec_slots_sva: row formed without a free slot or past the last row");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= slots_used)
  else $error("cmx_vec_slots_sva: statistics FIFO holds a row without a slot");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
  else $error("cmx_vec_slots_sva: statistics FIFO overrun");

  assert property (@(posedge clk) disable iff (!rst_n) stats_pop |-> stats_valid)
  else $error("cmx_vec_slots_sva: statistics popped from an empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      loop_done |-> slots_used == '0 && fifo_count == '0 && formed_q == rows)
  else $error("cmx_vec_slots_sva: slots or FIFO entries left at the loop end");

  assert property (@(posedge clk) disable iff (!rst_n)
      flush_q |-> slots_used == '0 && fifo_count == '0 && !stats_valid && ready_rows == '0 &&
      !err_pending && !row_math_busy && !ready_valid)
  else $error("cmx_vec_slots_sva: statistics state left after a flush");

endmodule

bind cmx_vec_top cmx_vec_slots_sva #(
    .SlotCountWidth($clog2(Cfg.stats_slots + 1)),
    .Slots         (Cfg.stats_slots),
    .CountWidth    (cmx_vec_pkg::VecCountWidth)
) u_vec_slots_sva (
    .clk          (clk),
    .rst_n        (rst_n_sync),
    .cmd_start    (cmd_start),
    .flush        (flush),
    .running      (u_seq.running),
    .loop_done    (u_seq.loop_done),
    .rows         (cmd.rows),
    .form_a       (u_seq.pass_load[0]),
    .stats_pop    (stats_pop),
    .slots_used   (u_seq.slots_used_q),
    .ready_rows   (u_seq.ready_rows_q),
    .err_pending  (u_seq.err_pop_valid),
    .push         (u_rowmath.push),
    .push_ready   (u_rowmath.push_ready),
    .stats_valid  (u_rowmath.stats_valid),
    .fifo_count   (u_rowmath.fifo_count),
    .row_math_busy(|u_rowmath.valid_q),
    .ready_valid  (ready_valid)
);

`default_nettype wire
