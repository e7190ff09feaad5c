// ============================================================================
// tb_cmx_pe_array.sv : PE array unit testbench
// ============================================================================
module tb_cmx_pe_array;
  import cmx_pkg::*;

  parameter int unsigned Dim = 8;

  localparam cmx_cfg_t Cfg = cmx_cfg(Dim);
  localparam int unsigned AccWidth = Cfg.acc_width;
  localparam int unsigned Watchdog = 20000;

  typedef enum int {
    KIND_INT8,
    KIND_INT4,
    KIND_FP,
    KIND_FP_NAN_ROW,
    KIND_INT_EXTREME,
    KIND_FP_EXTREME
  } kind_e;

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  function automatic bit fp_nan(input byte unsigned value);
    return (value & 8'h7F) == 8'h7F;
  endfunction

  // E4M3 value in units of 2^-9
  function automatic longint fp_units(input byte unsigned value);
    int     exponent;
    int     mantissa;
    longint magnitude;
    exponent = int'(value[6:3]);
    mantissa = int'(value[2:0]);
    if (exponent == 0) magnitude = longint'(mantissa);
    else magnitude = (longint'(mantissa) + 64'sd8) << (exponent - 1);
    return value[7] ? -magnitude : magnitude;
  endfunction

  function automatic longint int_value(input byte unsigned value);
    return longint'(byte'(value));
  endfunction

  // ==========================================================================
  // Tile
  // ==========================================================================
  class tile_c;
    int           k;
    bit           fp;
    bit           poison;
    byte unsigned a           []   [];
    byte unsigned b           []   [];
    longint       expected_sum[Dim][Dim];
    bit           expected_nan[Dim][Dim];

    function new(input int k_value, input bit fp_value);
      k      = k_value;
      fp     = fp_value;
      poison = ($urandom_range(0, 3) == 0);
      a      = new[Dim];
      b      = new[k];
      foreach (a[row]) a[row] = new[k];
      foreach (b[step]) b[step] = new[Dim];
    endfunction

    function void compute();
      for (int row = 0; row < Dim; row++) begin
        for (int col = 0; col < Dim; col++) begin
          longint total;
          bit     any_nan;
          total   = 0;
          any_nan = 0;
          for (int step = 0; step < k; step++) begin
            if (fp) begin
              any_nan |= fp_nan(a[row][step]) || fp_nan(b[step][col]);
              total += fp_units(a[row][step]) * fp_units(b[step][col]);
            end else begin
              total += int_value(a[row][step]) * int_value(b[step][col]);
            end
          end
          expected_sum[row][col] = total;
          expected_nan[row][col] = any_nan;
        end
      end
    endfunction
  endclass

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
  // DUT
  // ==========================================================================
  logic                                          clk;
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

  initial clk = 1'b0;
  always #5 clk = !clk;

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

  tile_c launch_queue   [  $];
  tile_c drain_queue    [  $];
  int    launch_step;
  int    credit;
  int    bubble_percent;
  int    ready_percent;
  wave_t skew           [Dim];

  int    passed;
  int    failed;
  int    drain_row;
  int    idle_cycles;

  function automatic void fail(input string message);
    failed++;
    if (failed <= 20) $display("FAIL %0t: %s", $time, message);
  endfunction

  function automatic void clear_feed();
    foreach (skew[depth]) skew[depth].valid = 0;
    launch_queue.delete();
    drain_queue.delete();
    launch_step = 0;
    credit      = 1;
    drain_row   = Dim - 1;
  endfunction

  function automatic wave_t next_wave();
    wave_t wave;
    tile_c tile;
    wave.valid = 0;
    if (launch_queue.size() == 0) return wave;
    if ($urandom_range(0, 99) < bubble_percent) return wave;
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
      void'(launch_queue.pop_front());
      launch_step = 0;
    end else begin
      launch_step++;
    end
    return wave;
  endfunction

  // Row i and column j see the wavefront launched i and j cycles ago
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
      longint got;
      got = longint'($signed(dr_acc[col]));
      if (dr_nan[col] != tile.expected_nan[drain_row][col]) begin
        fail($sformatf(
             "nan (%0d,%0d) got %0d expected %0d",
             drain_row,
             col,
             dr_nan[col],
             tile.expected_nan[drain_row][col]
             ));
      end else if (!tile.expected_nan[drain_row][col] && got != tile.expected_sum[drain_row][col]) begin
        fail($sformatf(
             "acc (%0d,%0d) k %0d fp %0d got %0d expected %0d",
             drain_row,
             col,
             tile.k,
             tile.fp,
             got,
             tile.expected_sum[drain_row][col]
             ));
      end else begin
        passed++;
      end
    end
    if (drain_row == 0) begin
      void'(drain_queue.pop_front());
      drain_row = Dim - 1;
    end else begin
      drain_row--;
    end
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
      skew[0] = next_wave();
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
  // Sequences act just after the falling edge, once the cycle loop has run
  task automatic wait_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      #1;
    end
  endtask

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
