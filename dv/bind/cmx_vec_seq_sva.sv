// ============================================================================
// cmx_vec_seq_sva.sv : vector row order and completion checker
// ============================================================================
`default_nettype none

module cmx_vec_seq_sva
  import cmx_vec_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              accept,
    input logic                              cmd_start,
    input logic                              running,
    input logic                              halt,
    input logic                              flush,
    input logic                              retire,
    input logic                              status_wr,
    input logic                              loop_done,
    input logic          [VecCountWidth-1:0] rows,
    input logic                              norm,
    input logic                              row_a_valid,
    input logic                              row_a_ready,
    input cmx_vec_row_t                      row_a,
    input logic                              row_b_valid,
    input logic                              row_b_ready,
    input cmx_vec_row_t                      row_b,
    input logic                              pload_valid,
    input logic                              ready_valid,
    input logic                              ready_err,
    input logic                              load_done,
    input logic                              load_err,
    input logic                              row_done_valid,
    input cmx_vec_done_t                     row_done
);

  // --------------------------------------------------------------------------
  // Rows of the running command
  // --------------------------------------------------------------------------
  logic [VecCountWidth-1:0] a_taken_q;
  logic [VecCountWidth-1:0] b_taken_q;
  logic [VecCountWidth-1:0] ready_q;
  logic [VecCountWidth-1:0] done_q;
  logic                     loaded_q;
  logic                     open_q;
  logic                     status_seen_q;
  logic                     started_q;
  logic                     aborted_q;
  logic                     loop_seen_q;
  logic                     restart;
  logic                     a_take;
  logic                     b_take;
  logic                     err_queue     [$];
  logic                     b_err;

  assign restart = cmd_start || flush;
  assign a_take  = row_a_valid && row_a_ready;
  assign b_take  = row_b_valid && row_b_ready;

  always_comb b_err = err_queue.size() != 0 && err_queue[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_taken_q     <= '0;
      b_taken_q     <= '0;
      ready_q       <= '0;
      done_q        <= '0;
      loaded_q      <= 1'b0;
      open_q        <= 1'b0;
      status_seen_q <= 1'b0;
      started_q     <= 1'b0;
      aborted_q     <= 1'b0;
      loop_seen_q   <= 1'b0;
      err_queue.delete();
    end else begin
      if (restart) begin
        a_taken_q <= '0;
        b_taken_q <= '0;
        ready_q   <= '0;
        done_q    <= '0;
        loaded_q  <= 1'b0;
        err_queue.delete();
      end else begin
        a_taken_q <= a_taken_q + VecCountWidth'(a_take);
        b_taken_q <= b_taken_q + VecCountWidth'(b_take);
        ready_q   <= ready_q + VecCountWidth'(ready_valid);
        done_q    <= done_q + VecCountWidth'(row_done_valid);
        if (load_done) loaded_q <= 1'b1;
        if (b_take && err_queue.size() != 0) void'(err_queue.pop_front());
        if (ready_valid) err_queue.push_back(ready_err);
      end

      if (accept) begin
        open_q        <= 1'b1;
        status_seen_q <= 1'b0;
        aborted_q     <= 1'b0;
        loop_seen_q   <= 1'b0;
      end else begin
        if (retire) open_q <= 1'b0;
        if (status_wr) status_seen_q <= 1'b1;
      end
      if (cmd_start) started_q <= 1'b1;
      else if (retire || flush) started_q <= 1'b0;
      if (halt && open_q) aborted_q <= 1'b1;
      if (loop_done) loop_seen_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      a_take |-> started_q && a_taken_q < rows && row_a.row == VecRowWidth'(a_taken_q) &&
      row_a.last == (a_taken_q + 1'b1 == rows))
  else $error("cmx_vec_seq_sva: port A row out of order, repeated or past the last");

  assert property (@(posedge clk) disable iff (!rst_n)
      b_take |-> started_q && b_taken_q < rows && b_taken_q < ready_q &&
      row_b.row == VecRowWidth'(b_taken_q) && row_b.last == (b_taken_q + 1'b1 == rows))
  else $error("cmx_vec_seq_sva: port B row out of order, repeated or before its statistics");

  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> row_b.skip == (b_err || load_err))
  else $error("cmx_vec_seq_sva: port B skip differs from the row's statistics or load error");

  assert property (@(posedge clk) disable iff (!rst_n) row_b_valid && norm |-> loaded_q)
  else $error("cmx_vec_seq_sva: port B row before the parameter load");

  assert property (@(posedge clk) disable iff (!rst_n)
      row_a_valid || row_b_valid || pload_valid |-> started_q)
  else $error("cmx_vec_seq_sva: row job outside a running command");

  assert property (@(posedge clk) disable iff (!rst_n) row_done_valid |-> done_q < rows)
  else $error("cmx_vec_seq_sva: more rows done than the command has");

  assert property (@(posedge clk) disable iff (!rst_n)
      loop_done |-> running && !loop_seen_q && done_q == rows)
  else $error("cmx_vec_seq_sva: loop end repeated or before the last row");

  assert property (@(posedge clk) disable iff (!rst_n)
      retire && started_q |-> loop_seen_q || aborted_q)
  else $error("cmx_vec_seq_sva: command retired before its last row");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !open_q || retire)
  else $error("cmx_vec_seq_sva: command accepted over an open command");

  assert property (@(posedge clk) disable iff (!rst_n) retire |-> open_q && status_seen_q)
  else $error("cmx_vec_seq_sva: retirement without its command or status entry");

  assert property (@(posedge clk) disable iff (!rst_n) status_wr |-> open_q && !status_seen_q)
  else $error("cmx_vec_seq_sva: second status entry for one command");

endmodule

bind cmx_vec_seq cmx_vec_seq_sva u_vec_seq_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .accept        (accept),
    .cmd_start     (cmd_start),
    .running       (running),
    .halt          (halt),
    .flush         (flush),
    .retire        (retire),
    .status_wr     (status_wr),
    .loop_done     (loop_done),
    .rows          (cmd.rows),
    .norm          (is_norm),
    .row_a_valid   (row_a_valid),
    .row_a_ready   (row_a_ready),
    .row_a         (row_a),
    .row_b_valid   (row_b_valid),
    .row_b_ready   (row_b_ready),
    .row_b         (row_b),
    .pload_valid   (pload_valid),
    .ready_valid   (ready_valid),
    .ready_err     (ready_err),
    .load_done     (load_done),
    .load_err      (load_err),
    .row_done_valid(row_done_valid),
    .row_done      (row_done)
);

`default_nettype wire
