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

  localparam cmx_cfg_t Cfg = cmx_cfg(Dim);
  localparam int unsigned AccWidth = Cfg.acc_width;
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

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  function automatic bit fp_nan(input byte unsigned value);
    return (value & 8'h7F) == 8'h7F;
  endfunction

  // E4M3 value in units of 2^-9
  function automatic longint fp_units(input byte unsigned value);
    longint magnitude;
    if (value[6:3] == 0) magnitude = longint'(value[2:0]);
    else magnitude = (longint'(value[2:0]) + 64'sd8) << (int'(value[6:3]) - 1);
    return value[7] ? -magnitude : magnitude;
  endfunction

  class tile_c;
    int           k;
    bit           fp;
    bit           poison;
    byte unsigned a           [Dim][];
    byte unsigned b           [  ] [Dim];
    longint       expected_sum[Dim][Dim];
    bit           expected_nan[Dim][Dim];

    function new(input int k_value, input bit fp_value);
      k      = k_value;
      fp     = fp_value;
      poison = ($urandom_range(0, 3) == 0);
      b      = new[k];
      foreach (a[row]) a[row] = new[k];
      for (int step = 0; step < k; step++) begin
        for (int lane = 0; lane < Dim; lane++) begin
          a[lane][step] = 8'($urandom_range(0, 255));
          b[step][lane] = 8'($urandom_range(0, 255));
        end
      end
      for (int row = 0; row < Dim; row++) begin
        for (int col = 0; col < Dim; col++) begin
          expected_sum[row][col] = 0;
          expected_nan[row][col] = 0;
          for (int step = 0; step < k; step++) begin
            if (fp) begin
              expected_nan[row][col] |= fp_nan(a[row][step]) || fp_nan(b[step][col]);
              expected_sum[row][col] += fp_units(a[row][step]) * fp_units(b[step][col]);
            end else begin
              expected_sum[row][col] += longint'(byte'(a[row][step])) * longint'(byte'(b[step][col]));
            end
          end
        end
      end
    endfunction
  endclass

  function automatic tile_c make_tile(input int k, input bit fp);
    tile_c tile;
    tile = new(k, fp);
    return tile;
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                          rst_n;
  logic                                          flush;
  logic          [        Dim-1:0][         7:0] wf_a;
  logic          [        Dim-1:0][         7:0] wf_b;
  cmx_wf_flags_t [        Dim-1:0]               wf_flags;
  logic                                          drain_free;
  logic                                          dr_valid;
  logic                                          dr_ready;
  logic          [        Dim-1:0][AccWidth-1:0] dr_acc;
  logic          [        Dim-1:0]               dr_nan;
  logic          [DimIdxWidth-1:0]               dr_row;
  logic                                          dr_last;
  logic                                          dr_poison;

  cmx_pe_array #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .wf_a      (wf_a),
      .wf_b      (wf_b),
      .wf_flags  (wf_flags),
      .drain_free(drain_free),
      .dr_valid  (dr_valid),
      .dr_ready  (dr_ready),
      .dr_acc    (dr_acc),
      .dr_nan    (dr_nan),
      .dr_row    (dr_row),
      .dr_last   (dr_last),
      .dr_poison (dr_poison)
  );

  // ==========================================================================
  // Feed model
  // ==========================================================================
  typedef struct {
    bit           valid;
    bit           first;
    bit           last;
    bit           poison;
    bit           fp;
    byte unsigned a[Dim];
    byte unsigned b[Dim];
  } wave_t;

  tile_c launch_queue  [  $];
  tile_c drain_queue   [  $];
  int    launch_cycle  [  $];
  int    launch_step;
  int    credit;
  wave_t skew          [Dim];

  // Ready plan: a stall of stall_length cycles before row stall_row of each
  // tile, random readiness otherwise
  int    ready_percent;
  int    stall_row;
  int    stall_length;
  int    stall_left;
  int    stalled_tile;
  int    tiles_done;

  int    cycle;
  int    drain_row;
  int    idle_cycles;
  bit    popped_q;
  bit    popped_last_q;
  int    full_cycles;
  int    timed_rows;

  function automatic void fail(input string message);
    failed++;
    if (failed <= 20) $display("FAIL Dim=%0d cycle %0d: %s", Dim, cycle, message);
  endfunction

  function automatic void clear_feed();
    foreach (skew[depth]) skew[depth].valid = 0;
    launch_queue.delete();
    drain_queue.delete();
    launch_cycle.delete();
    launch_step = 0;
    credit      = 1;
    drain_row   = Dim - 1;
    stall_left  = 0;
  endfunction

  function automatic wave_t next_wave();
    wave_t wave;
    tile_c tile;
    wave.valid = 0;
    if (launch_queue.size() == 0) return wave;
    tile = launch_queue[0];
    if (launch_step == tile.k - 1 && credit == 0) return wave;
    wave.valid  = 1;
    wave.first  = (launch_step == 0);
    wave.last   = (launch_step == tile.k - 1);
    wave.poison = wave.last && tile.poison;
    wave.fp     = tile.fp;
    for (int lane = 0; lane < Dim; lane++) begin
      wave.a[lane] = tile.a[lane][launch_step];
      wave.b[lane] = tile.b[launch_step][lane];
    end
    if (wave.last) begin
      credit--;
      drain_queue.push_back(tile);
      launch_cycle.push_back(cycle);
      void'(launch_queue.pop_front());
      launch_step = 0;
    end else begin
      launch_step++;
    end
    return wave;
  endfunction

  function automatic void drive_skew();
    for (int lane = 0; lane < Dim; lane++) begin
      wf_a[lane]            = skew[lane].a[lane];
      wf_b[lane]            = skew[lane].b[lane];
      wf_flags[lane].valid  = skew[lane].valid;
      wf_flags[lane].first  = skew[lane].first;
      wf_flags[lane].last   = skew[lane].last;
      wf_flags[lane].poison = skew[lane].poison;
      wf_flags[lane].fp     = skew[lane].valid && skew[lane].fp;
    end
  endfunction

  // ==========================================================================
  // Drain checker
  // ==========================================================================
  function automatic void check_row();
    tile_c tile;
    if (drain_queue.size() == 0) begin
      fail("drain row with no tile outstanding");
      return;
    end
    tile = drain_queue[0];
    if (int'(dr_row) != drain_row || dr_last != (drain_row == 0) || dr_poison != tile.poison) begin
      fail($sformatf(
           "row %0d last %0d poison %0d, expected row %0d poison %0d",
           dr_row,
           dr_last,
           dr_poison,
           drain_row,
           tile.poison
           ));
    end
    for (int col = 0; col < Dim; col++) begin
      if (dr_nan[col] != tile.expected_nan[drain_row][col]) begin
        fail($sformatf("nan (%0d,%0d) got %0d", drain_row, col, dr_nan[col]));
      end else if (!tile.expected_nan[drain_row][col] && longint'($signed(
              dr_acc[col]
          )) != tile.expected_sum[drain_row][col]) begin
        fail($sformatf(
             "acc (%0d,%0d) k %0d fp %0d got %0d expected %0d",
             drain_row,
             col,
             tile.k,
             tile.fp,
             longint'($signed(
                 dr_acc[col]
             )),
             tile.expected_sum[drain_row][col]
             ));
      end else begin
        passed++;
      end
    end
    if (drain_row == 0) begin
      tiles_done++;
      void'(drain_queue.pop_front());
      drain_row = Dim - 1;
    end else begin
      drain_row--;
    end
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
      skew[0] = next_wave();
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
  task automatic wait_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic wait_drained();
    while (launch_queue.size() != 0 || drain_queue.size() != 0) wait_cycles(1);
    wait_cycles(8);
    if (dr_valid) fail("drain row after the last tile");
  endtask

  task automatic flush_array();
    flush = 1'b1;
    wait_cycles(1);
    flush = 1'b0;
    clear_feed();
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
    clear_feed();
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
