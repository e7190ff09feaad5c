// ============================================================================
// cmx_vec_row_bound_sva.sv : vector row completion bound checker
// ============================================================================
`default_nettype none

module cmx_vec_row_bound_sva #(
    parameter int unsigned JobWait      = 2,
    parameter int unsigned StatsLatency = 8,
    parameter int unsigned PopLatency   = 4,
    parameter int unsigned DoneLatency  = 4,
    parameter int unsigned LoadLatency  = 8,
    parameter int unsigned RowBound     = 40,
    parameter int unsigned CommandBound = 100,
    parameter int unsigned CountWidth   = 17
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_start,
    input logic flush,
    input logic halt,
    input logic loop_done,
    input logic form_a,
    input logic row_a_valid,
    input logic row_a_ready,
    input logic row_b_valid,
    input logic row_b_ready,
    input logic pload_valid,
    input logic pload_ready,
    input logic ready_valid,
    input logic stats_pop,
    input logic load_done,
    input logic row_done_valid
);

  // --------------------------------------------------------------------------
  // Stage ages, as the proof's environment counts them
  // --------------------------------------------------------------------------
  // The bound holds only while every stage met its stand-in latency, so a
  // command is checked only if no stage was slower since its start.
  logic            [CountWidth-1:0] a_taken_q;
  logic            [CountWidth-1:0] b_taken_q;
  logic            [CountWidth-1:0] ready_q;
  logic            [CountWidth-1:0] popped_q;
  logic            [CountWidth-1:0] done_q;
  logic            [CountWidth-1:0] formed_q;
  logic                             pload_taken_q;
  logic                             loaded_q;
  int unsigned                      a_wait_q;
  int unsigned                      b_wait_q;
  int unsigned                      pload_wait_q;
  int unsigned                      stats_age_q;
  int unsigned                      pop_age_q;
  int unsigned                      done_age_q;
  int unsigned                      load_age_q;
  int unsigned                      command_age_q;
  logic                             command_open_q;
  logic                             slow_q;
  logic                             slow_now;
  logic                             restart;
  int unsigned                      form_cycle     [$];
  longint unsigned                  cycle_q;

  assign restart = cmd_start || flush;

  always_comb begin
    slow_now = 1'b0;
    if (row_a_valid && !row_a_ready && a_wait_q >= JobWait - 1) slow_now = 1'b1;
    if (row_b_valid && !row_b_ready && b_wait_q >= JobWait - 1) slow_now = 1'b1;
    if (pload_valid && !pload_ready && pload_wait_q >= JobWait - 1) slow_now = 1'b1;
    if (ready_q != a_taken_q && !ready_valid && stats_age_q >= StatsLatency - 1) slow_now = 1'b1;
    if (popped_q != b_taken_q && !stats_pop && pop_age_q >= PopLatency - 1) slow_now = 1'b1;
    if (done_q != popped_q && !row_done_valid && done_age_q >= DoneLatency - 1) slow_now = 1'b1;
    if (pload_taken_q && !loaded_q && !load_done && load_age_q >= LoadLatency - 1) slow_now = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_taken_q      <= '0;
      b_taken_q      <= '0;
      ready_q        <= '0;
      popped_q       <= '0;
      done_q         <= '0;
      formed_q       <= '0;
      pload_taken_q  <= 1'b0;
      loaded_q       <= 1'b0;
      a_wait_q       <= 0;
      b_wait_q       <= 0;
      pload_wait_q   <= 0;
      stats_age_q    <= 0;
      pop_age_q      <= 0;
      done_age_q     <= 0;
      load_age_q     <= 0;
      command_age_q  <= 0;
      command_open_q <= 1'b0;
      slow_q         <= 1'b0;
      cycle_q        <= 0;
      form_cycle.delete();
    end else begin
      cycle_q      <= cycle_q + 1;
      a_wait_q     <= (row_a_valid && !row_a_ready) ? a_wait_q + 1 : 0;
      b_wait_q     <= (row_b_valid && !row_b_ready) ? b_wait_q + 1 : 0;
      pload_wait_q <= (pload_valid && !pload_ready) ? pload_wait_q + 1 : 0;
      stats_age_q  <= (ready_q != a_taken_q && !ready_valid && !restart) ? stats_age_q + 1 : 0;
      pop_age_q    <= (popped_q != b_taken_q && !stats_pop && !restart) ? pop_age_q + 1 : 0;
      done_age_q   <= (done_q != popped_q && !row_done_valid && !restart) ? done_age_q + 1 : 0;
      load_age_q   <= (pload_taken_q && !loaded_q && !load_done && !restart) ? load_age_q + 1 : 0;

      if (restart) begin
        a_taken_q     <= '0;
        b_taken_q     <= '0;
        ready_q       <= '0;
        popped_q      <= '0;
        done_q        <= '0;
        formed_q      <= '0;
        pload_taken_q <= 1'b0;
        loaded_q      <= 1'b0;
        slow_q        <= 1'b0;
        form_cycle.delete();
      end else begin
        a_taken_q <= a_taken_q + CountWidth'(row_a_valid && row_a_ready);
        b_taken_q <= b_taken_q + CountWidth'(row_b_valid && row_b_ready);
        ready_q   <= ready_q + CountWidth'(ready_valid);
        popped_q  <= popped_q + CountWidth'(stats_pop);
        done_q    <= done_q + CountWidth'(row_done_valid);
        formed_q  <= formed_q + CountWidth'(form_a);
        if (pload_valid && pload_ready) pload_taken_q <= 1'b1;
        if (load_done) loaded_q <= 1'b1;
        if (slow_now) slow_q <= 1'b1;
        if (form_a) form_cycle.push_back(int'(cycle_q));
        if (row_done_valid && form_cycle.size() != 0) void'(form_cycle.pop_front());
      end

      if (cmd_start) begin
        command_open_q <= 1'b1;
        command_age_q  <= 1;
      end else if (loop_done || halt || flush) begin
        command_open_q <= 1'b0;
      end else if (command_open_q) begin
        command_age_q <= command_age_q + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      row_done_valid && !halt && !slow_q && !slow_now && form_cycle.size() != 0 |->
      cycle_q - longint'(form_cycle[0]) <= RowBound)
  else
    $error("cmx_vec_row_bound_sva: row done later than %0d cycles after its port A job", RowBound);

  assert property (@(posedge clk) disable iff (!rst_n)
      command_open_q && !halt && !slow_q && !slow_now |-> command_age_q <= CommandBound)
  else
    $error("cmx_vec_row_bound_sva: loop end later than %0d cycles after the start", CommandBound);

endmodule

bind cmx_vec_seq cmx_vec_row_bound_sva u_vec_row_bound_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_start     (cmd_start),
    .flush         (flush),
    .halt          (halt),
    .loop_done     (loop_done),
    .form_a        (pass_load[0]),
    .row_a_valid   (row_a_valid),
    .row_a_ready   (row_a_ready),
    .row_b_valid   (row_b_valid),
    .row_b_ready   (row_b_ready),
    .pload_valid   (pload_valid),
    .pload_ready   (pload_ready),
    .ready_valid   (ready_valid),
    .stats_pop     (stats_pop),
    .load_done     (load_done),
    .row_done_valid(row_done_valid)
);

`default_nettype wire
