// ============================================================================
// tb_cmx_pe_drain.sv : PE array drain under backpressure and flush
// ============================================================================
module tb_cmx_pe_drain_bench #(
    parameter int unsigned Dim = 8
) (
    input  logic clk,
    output bit   done,
    output int   passed,
    output int   failed
);
  import cmx_pkg::*;

  localparam int unsigned Watchdog = 5000;
  localparam int unsigned MaxStall = 40;

  // Cycles from the last capture, in PE(Dim-1, Dim-1), to the first drain
  // row when the drain path is empty, and cycles from flush to the first
  // wavefront the PEs keep.
  localparam int unsigned DrainLatency = 2;
  localparam int unsigned FlushGap = 4;

  // Row Dim-1 sees the last wavefront Dim-1 cycles after it is launched, and
  // it reaches the last column and its accumulate stage Dim+1 cycles later.
  localparam int unsigned LastCapture = 2 * Dim;

  `include "tb_pe_wavefront.svh"

  function automatic tile_c make_tile(input int k, input bit fp);
    tile_c tile;
    tile = new(k, fp);
    tile.fill_random();
    tile.compute();
    return tile;
  endfunction

  // ==========================================================================
  // Drain timing and ready plan
  // ==========================================================================
  int launch_cycle[$];

  // Ready plan: a stall of stall_length cycles before row stall_row of each
  // tile, random readiness otherwise
  int ready_percent;
  int stall_row;
  int stall_length;
  int stall_left;
  int stalled_tile;

  int cycle;
  int idle_cycles;
  bit popped_q;
  bit popped_last_q;
  int full_cycles;
  int timed_rows;

  function automatic void fail(input string message);
    failed++;
    if (failed <= 20) $display("FAIL Dim=%0d cycle %0d: %s", Dim, cycle, message);
  endfunction

  function automatic void clear_bench();
    clear_feed();
    launch_cycle.delete();
    stall_left = 0;
  endfunction

  // First row of a tile, with the drain path empty and ready high, comes a
  // fixed time after its last launch
  function automatic void check_first_row();
    int expected;
    if (drain_row != Dim - 1 || launch_cycle.size() == 0) return;
    expected = launch_cycle[0] + LastCapture + DrainLatency;
    if (cycle < expected) fail($sformatf("first row %0d cycles early", expected - cycle));
    if (cycle == expected) timed_rows++;
  endfunction

  function automatic bit drive_ready();
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (dr_valid && drain_row == stall_row && stall_length > 0 && stalled_tile != tiles_done) begin
      stalled_tile = tiles_done;
      stall_left   = stall_length - 1;
      return 1'b0;
    end
    return $urandom_range(0, 99) < ready_percent;
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      // A popped row that was not the last must be followed by the next
      // row, whatever the stall before it.
      if (popped_q && !popped_last_q && !dr_valid && !flush) fail("drain stopped inside a tile");
      if (dr_valid && drain_queue.size() == 0) fail("drain row with no tile outstanding");
      if (u_dut.fifo_full) full_cycles++;

      dr_ready = drive_ready();
      popped_q = dr_valid && dr_ready && !flush;
      popped_last_q = popped_q && dr_last;
      if (dr_valid && (launch_cycle.size() != 0) && drain_row == Dim - 1) check_first_row();
      if (popped_q) begin
        if (drain_row == Dim - 1) void'(launch_cycle.pop_front());
        check_row();
        idle_cycles = 0;
      end

      for (int depth = Dim - 1; depth > 0; depth--) skew[depth] = skew[depth-1];
      skew[0] = next_wave(1'b0);
      if (skew[0].valid && skew[0].last) launch_cycle.push_back(cycle);
      drive_skew();

      if (drain_free) credit++;
      if (credit > 1) fail("drain_free returned a credit twice");

      if (launch_queue.size() != 0 || drain_queue.size() != 0) idle_cycles++;
      if (idle_cycles > Watchdog) begin
        fail("no progress");
        idle_cycles = 0;
        clear_bench();
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic wait_drained();
    while (launch_queue.size() != 0 || drain_queue.size() != 0) wait_cycles(1);
    wait_cycles(8);
    if (dr_valid) fail("drain row after the last tile");
  endtask

  task automatic flush_array();
    flush = 1'b1;
    wait_cycles(1);
    flush = 1'b0;
    clear_bench();
    popped_q = 0;
    drive_skew();
    wait_cycles(FlushGap - 2);
  endtask

  // Back-to-back tiles of one depth in random formats
  task automatic run_tiles(input int tiles, input int k, input int ready);
    ready_percent = ready;
    stall_length  = 0;
    for (int index = 0; index < tiles; index++)
      launch_queue.push_back(make_tile(k, $urandom_range(0, 1)));
    wait_drained();
  endtask

  // One stall of the given length before a random row of every tile
  task automatic run_stall(input int length);
    ready_percent = 100;
    stall_length  = length;
    stall_row     = $urandom_range(0, Dim - 1);
    for (int index = 0; index < 3; index++)
      launch_queue.push_back(make_tile($urandom_range(1, Dim), $urandom_range(0, 1)));
    wait_drained();
    stall_length = 0;
  endtask

  // Flush at the given cycle of a drain, then prove the array idle and run a
  // tile through it
  task automatic run_flush(input int offset, input bit stalled);
    tile_c tile;
    ready_percent = stalled ? 40 : 100;
    stall_length  = stalled ? $urandom_range(1, 8) : 0;
    stall_row     = $urandom_range(0, Dim - 1);
    launch_queue.push_back(make_tile($urandom_range(1, Dim), $urandom_range(0, 1)));
    launch_queue.push_back(make_tile($urandom_range(1, 4), $urandom_range(0, 1)));
    while (drain_queue.size() == 0) wait_cycles(1);
    wait_cycles(LastCapture - 4 + offset);
    flush_array();
    stall_length  = 0;
    ready_percent = 100;
    wait_cycles(4 * Dim);
    if (dr_valid || drain_free)
      fail($sformatf("array not idle after a flush at offset %0d", offset));
    tile = make_tile($urandom_range(1, Dim), $urandom_range(0, 1));
    launch_queue.push_back(tile);
    wait_drained();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    done         = 0;
    passed       = 0;
    failed       = 0;
    cycle        = 0;
    idle_cycles  = 0;
    full_cycles  = 0;
    timed_rows   = 0;
    tiles_done   = 0;
    stalled_tile = -1;
    popped_q     = 0;
    flush        = 1'b0;
    dr_ready     = 1'b0;
    rst_n        = 1'b0;
    stall_length = 0;
    clear_bench();
    drive_skew();
    wait_cycles(3);
    rst_n = 1'b1;

    // back-to-back tiles at the shortest and the array depth
    run_tiles(20, 1, 100);
    run_tiles(20, Dim, 100);
    run_tiles(20, 1, 50);
    run_tiles(20, Dim, 70);
    if (timed_rows == 0) fail("no tile drained at the stated latency");

    // every stall length, ending with the FIFO full
    for (int length = 0; length <= MaxStall; length++) run_stall(length);
    if (full_cycles == 0) fail("drain FIFO never filled");

    // flush in every cycle of a drain, free-running and stalled
    for (int offset = 0; offset <= int'(Dim) + 12; offset++) begin
      run_flush(offset, 1'b0);
      run_flush(offset, 1'b1);
    end

    $display("Dim=%0d: %0d passed, %0d failed, %0d cycles with the drain FIFO full", Dim, passed,
             failed, full_cycles);
    done = 1;
  end

endmodule

module tb_cmx_pe_drain;
  bit clk;
  bit done_small;
  bit done_full;
  int passed_small;
  int passed_full;
  int failed_small;
  int failed_full;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_cmx_pe_drain_bench #(
      .Dim(8)
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .passed(passed_small),
      .failed(failed_small)
  );

  tb_cmx_pe_drain_bench #(
      .Dim(32)
  ) u_full (
      .clk   (clk),
      .done  (done_full),
      .passed(passed_full),
      .failed(failed_full)
  );

  initial begin
    wait (done_small && done_full);
    $display("%0d passed, %0d failed", passed_small + passed_full, failed_small + failed_full);
    if (failed_small + failed_full != 0) $fatal(1);
    $finish;
  end

endmodule
