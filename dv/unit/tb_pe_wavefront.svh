// ============================================================================
// tb_pe_wavefront.svh : PE array wavefront feed and drain reference
// ============================================================================
// Included in the body of a PE array testbench module, which declares Dim,
// clk, passed, failed and fail() of its own.

localparam cmx_cfg_t Cfg = cmx_cfg(Dim);
localparam int unsigned AccWidth = Cfg.acc_width;

// ============================================================================
// Reference arithmetic
// ============================================================================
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

// ============================================================================
// Tile
// ============================================================================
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

  // Random bytes on both operands, in either format
  function void fill_random();
    for (int step = 0; step < k; step++) begin
      for (int lane = 0; lane < Dim; lane++) begin
        a[lane][step] = 8'($urandom_range(0, 255));
        b[step][lane] = 8'($urandom_range(0, 255));
      end
    end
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

// ============================================================================
// DUT
// ============================================================================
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

// ============================================================================
// Feed model
// ============================================================================
typedef struct {
  bit           valid;
  bit           first;
  bit           last;
  bit           poison;
  bit           fp;
  byte unsigned a[Dim];
  byte unsigned b[Dim];
} wave_t;

tile_c launch_queue[$];
tile_c drain_queue [$];
int    launch_step;
int    credit;
wave_t skew        [Dim];
int    drain_row;
int    tiles_done;

function automatic void clear_feed();
  foreach (skew[depth]) skew[depth].valid = 0;
  launch_queue.delete();
  drain_queue.delete();
  launch_step = 0;
  credit      = 1;
  drain_row   = Dim - 1;
endfunction

// A held cycle launches nothing, as does a last wavefront without a credit
function automatic wave_t next_wave(input bit hold);
  wave_t wave;
  tile_c tile;
  wave.valid = 0;
  if (launch_queue.size() == 0 || hold) return wave;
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

// ============================================================================
// Drain checker
// ============================================================================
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
    tiles_done++;
    void'(drain_queue.pop_front());
    drain_row = Dim - 1;
  end else begin
    drain_row--;
  end
endfunction

// ============================================================================
// Waits
// ============================================================================
// Sequences act just after the falling edge, once the cycle loop has run
task automatic wait_cycles(input int count);
  repeat (count) begin
    @(negedge clk);
    #1;
  end
endtask
