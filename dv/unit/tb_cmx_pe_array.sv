// ============================================================================
// tb_cmx_pe_array.sv : PE array unit testbench
// ============================================================================
module tb_cmx_pe_array;
  import cmx_pkg::*;

  parameter int unsigned Dim = 8;

  localparam int unsigned Watchdog = 20000;

  typedef enum int {
    KIND_INT8,
    KIND_INT4,
    KIND_FP,
    KIND_FP_NAN_ROW,
    KIND_INT_EXTREME,
    KIND_FP_EXTREME
  } kind_e;

  logic clk;
  int   passed;
  int   failed;

  `include "tb_pe_wavefront.svh"

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ==========================================================================
  // Operand generators
  // ==========================================================================
  function automatic byte unsigned random_fp(input int nan_percent);
    int           pick;
    byte unsigned sign;
    pick = $urandom_range(0, 99);
    sign = ($urandom_range(0, 1) == 1) ? 8'h80 : 8'h00;
    if (pick < nan_percent) return sign | 8'h7F;
    pick = $urandom_range(0, 99);
    if (pick < 15) return sign;
    if (pick < 35) return sign | 8'($urandom_range(1, 7));
    if (pick < 45) return sign | 8'h7E;
    if (pick < 50) return sign | 8'h08;
    return sign | 8'($urandom_range(8, 8'h7E));
  endfunction

  function automatic tile_c make_tile(input kind_e kind, input int k);
    tile_c tile;
    int    nan_percent;
    int    nan_row;
    tile        = new(k, kind inside {KIND_FP, KIND_FP_NAN_ROW, KIND_FP_EXTREME});
    nan_percent = ($urandom_range(0, 2) == 0) ? 2 : 0;
    nan_row     = $urandom_range(0, Dim - 1);
    for (int step = 0; step < k; step++) begin
      for (int lane = 0; lane < Dim; lane++) begin
        case (kind)
          KIND_INT8: begin
            tile.a[lane][step] = 8'($urandom_range(0, 255));
            tile.b[step][lane] = 8'($urandom_range(0, 255));
          end
          KIND_INT4: begin
            tile.a[lane][step] = 8'($urandom_range(0, 255));
            tile.b[step][lane] = 8'($urandom_range(0, 15) ^ 8) - 8'd8;
          end
          KIND_FP: begin
            tile.a[lane][step] = random_fp(nan_percent);
            tile.b[step][lane] = random_fp(nan_percent);
          end
          KIND_FP_NAN_ROW: begin
            tile.a[lane][step] = (lane == nan_row) ? 8'hFF : random_fp(0);
            tile.b[step][lane] = random_fp(0);
          end
          KIND_INT_EXTREME: begin
            tile.a[lane][step] = 8'h80;
            tile.b[step][lane] = (lane == 0) ? 8'h7F : 8'h80;
          end
          default: begin
            tile.a[lane][step] = (lane == 1) ? 8'hFE : 8'h7E;
            tile.b[step][lane] = (lane == 2) ? 8'h01 : 8'h7E;
          end
        endcase
      end
    end
    tile.compute();
    return tile;
  endfunction

  // ==========================================================================
  // Bench state
  // ==========================================================================
  int bubble_percent;
  int ready_percent;
  int idle_cycles;

  function automatic void fail(input string message);
    failed++;
    if (failed <= 20) $display("FAIL %0t: %s", $time, message);
  endfunction

  // Random launch bubbles, drawn only while a tile waits
  function automatic bit launch_bubble();
    if (launch_queue.size() == 0) return 1'b0;
    return $urandom_range(0, 99) < bubble_percent;
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // Inputs change on the falling edge, so every value below is the one the
  // DUT samples at the next rising edge.
  always @(negedge clk) begin
    if (rst_n) begin
      dr_ready = ($urandom_range(0, 99) < ready_percent);
      if (dr_valid && dr_ready && !flush) begin
        check_row();
        idle_cycles = 0;
      end

      for (int depth = Dim - 1; depth > 0; depth--) skew[depth] = skew[depth-1];
      skew[0] = next_wave(launch_bubble());
      if (skew[0].valid) idle_cycles = 0;
      drive_skew();

      if (drain_free) credit++;
      if (credit > 1) fail("drain_free returned a credit twice");

      if (launch_queue.size() != 0 || drain_queue.size() != 0) idle_cycles++;
      if (idle_cycles > Watchdog) begin
        fail("no progress");
        idle_cycles = 0;
        clear_feed();
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic wait_drained();
    while (launch_queue.size() != 0 || drain_queue.size() != 0) wait_cycles(1);
    wait_cycles(3 * Dim);
  endtask

  // The PEs take flush three cycles late, so no wavefront may reach them
  // before then.
  task automatic flush_array();
    flush = 1'b1;
    wait_cycles(1);
    flush = 1'b0;
    clear_feed();
    drive_skew();
    if (dr_valid) fail("drain row in the cycle after flush");
    wait_cycles(2);
  endtask

  function automatic int random_k();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return 1;
    if (pick == 1) return $urandom_range(2, 4);
    return $urandom_range(1, 300);
  endfunction

  task automatic run_command(input kind_e kind, input int tiles);
    bubble_percent = ($urandom_range(0, 1) == 1) ? 0 : $urandom_range(5, 30);
    ready_percent  = ($urandom_range(0, 1) == 1) ? 100 : $urandom_range(30, 90);
    for (int index = 0; index < tiles; index++) launch_queue.push_back(make_tile(kind, random_k()));
    wait_drained();
  endtask

  // Flush at a random point, then launch again as early as the feed can
  task automatic run_flush(input kind_e kind);
    bubble_percent = 10;
    ready_percent  = 50;
    for (int index = 0; index < 6; index++) launch_queue.push_back(make_tile(kind, random_k()));
    wait_cycles($urandom_range(1, 700));
    flush_array();
    for (int index = 0; index < 4; index++) launch_queue.push_back(make_tile(kind, random_k()));
    wait_drained();
  endtask

  // Flush at each cycle around the last capture of a lone tile. Nothing may
  // drain afterwards, whether the capture came before or after the flush.
  task automatic run_flush_sweep(input int offset);
    bubble_percent = 0;
    ready_percent  = 100;
    launch_queue.push_back(make_tile(KIND_INT8, $urandom_range(1, 6)));
    while (drain_queue.size() == 0) wait_cycles(1);
    wait_cycles(2 * Dim - 1 + offset);
    flush_array();
    wait_cycles(4 * Dim);
    launch_queue.push_back(make_tile(KIND_INT8, $urandom_range(1, 6)));
    wait_drained();
  endtask

  // Reset in mid-traffic, then launch in the first cycle after release
  task automatic run_reset(input kind_e kind);
    bubble_percent = 10;
    ready_percent  = 60;
    for (int index = 0; index < 6; index++) launch_queue.push_back(make_tile(kind, random_k()));
    wait_cycles($urandom_range(1, 700));
    rst_n = 1'b0;
    clear_feed();
    drive_skew();
    wait_cycles(2);
    @(posedge clk);
    #1 rst_n = 1'b1;
    bubble_percent = 0;
    for (int index = 0; index < 4; index++) launch_queue.push_back(make_tile(kind, random_k()));
    wait_drained();
  endtask

  // The format travels with each wavefront, so tiles of both formats can
  // follow each other without a gap.
  task automatic run_mixed(input int tiles);
    kind_e kinds[4] = '{KIND_INT8, KIND_FP, KIND_INT4, KIND_FP_NAN_ROW};
    bubble_percent = 0;
    ready_percent  = ($urandom_range(0, 1) == 1) ? 100 : $urandom_range(30, 90);
    for (int index = 0; index < tiles; index++)
      launch_queue.push_back(make_tile(kinds[$urandom_range(0, 3)], random_k()));
    wait_drained();
  endtask

  initial begin
    passed      = 0;
    failed      = 0;
    idle_cycles = 0;
    flush       = 1'b0;
    dr_ready    = 1'b0;
    rst_n       = 1'b0;
    clear_feed();
    drive_skew();
    wait_cycles(3);
    rst_n = 1'b1;

    // back-to-back tiles in every mode
    run_command(KIND_INT8, 40);
    run_command(KIND_INT4, 30);
    run_command(KIND_FP, 40);
    run_command(KIND_FP_NAN_ROW, 10);
    run_command(KIND_INT8, 20);
    run_command(KIND_FP, 30);
    run_mixed(40);

    // extremes over the longest reduction
    bubble_percent = 0;
    launch_queue.push_back(make_tile(KIND_INT_EXTREME, MaxK));
    wait_drained();
    launch_queue.push_back(make_tile(KIND_FP_EXTREME, MaxK));
    wait_drained();

    // flush near the drain start
    for (int offset = -2 * int'(Dim); offset <= 3; offset++) run_flush_sweep(offset);

    // flush and reset in mid-traffic
    for (int round = 0; round < 4; round++) begin
      run_flush(round[0] ? KIND_FP : KIND_INT8);
      run_reset(round[0] ? KIND_INT4 : KIND_FP);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
