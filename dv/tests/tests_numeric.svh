// ============================================================================
// tests_numeric.svh : FP8, INT4 and float-output tests
// ============================================================================

// ============================================================================
// Expected screen counts
// ============================================================================
typedef struct {
  int     slot;
  longint nans;
  longint subnormals;
  longint saturations;
  bit     zero_policy;
} numeric_expect_t;

numeric_expect_t numeric_queue[$];
bit numeric_sat_known = 1;

function automatic bit e4m3_is_nan(input logic [7:0] value);
  return value[6:0] == 7'h7F;
endfunction

function automatic bit e4m3_is_subnormal(input logic [7:0] value);
  return value[6:3] == 4'h0 && value[2:0] != 3'h0;
endfunction

// NaN and subnormal elements of a strided byte matrix
function automatic void count_e4m3(input longint base, input longint rows, input longint stride,
                                   input longint row_bytes, output longint nans,
                                   output longint subnormals);
  bit   [255:0] data;
  logic [  7:0] value;
  nans       = 0;
  subnormals = 0;
  for (longint r = 0; r < rows; r++) begin
    for (longint c = 0; c < row_bytes; c++) begin
      if (c % 32 == 0) cmx_spad_peek(int'(base + r * stride + c / 32), data);
      value = data[8*(c%32)+:8];
      if (e4m3_is_nan(value)) nans++;
      else if (e4m3_is_subnormal(value)) subnormals++;
    end
  end
endfunction

// An A element is counted once per n tile and a B element once per m tile.
// CONV padding is never read, so only pixels inside the image count.
function automatic void screen_counts(input cmx_desc_t desc, output longint nans,
                                      output longint subnormals);
  longint a_nans;
  longint a_subnormals;
  longint b_nans;
  longint b_subnormals;
  longint n_tiles;
  longint m_tiles;

  nans       = 0;
  subnormals = 0;
  if (desc.in_fmt != IN_E4_E4) return;
  n_tiles = ceil_div(desc.n, Dim);
  m_tiles = ceil_div(desc.m, Dim);

  if (desc.opcode == OP_GEMM) begin
    count_e4m3(desc.a_base, desc.m, desc.a_stride, desc.w2.gemm.k, a_nans, a_subnormals);
  end else begin
    longint pixel_nans      [];
    longint pixel_subnormals[];
    longint pixels;
    longint nan_count;
    longint subnormal_count;
    int     y;
    int     x;
    int     pixel;
    pixels           = longint'(desc.height) * desc.width;
    pixel_nans       = new[pixels];
    pixel_subnormals = new[pixels];
    for (longint p = 0; p < pixels; p++) begin
      count_e4m3(desc.a_base + p * desc.a_stride, 1, 0, desc.w2.conv.ch, nan_count,
                 subnormal_count);
      pixel_nans[p]       = nan_count;
      pixel_subnormals[p] = subnormal_count;
    end
    a_nans       = 0;
    a_subnormals = 0;
    for (int m = 0; m < int'(desc.m); m++) begin
      for (int kh = 0; kh < int'(desc.kh); kh++) begin
        for (int kw = 0; kw < int'(desc.kw); kw++) begin
          y = (m / int'(desc.w2.conv.ow)) * int'(desc.conv_stride) - int'(desc.pad_top) +
              kh * int'(desc.dilation);
          x = (m % int'(desc.w2.conv.ow)) * int'(desc.conv_stride) - int'(desc.pad_left) +
              kw * int'(desc.dilation);
          if (y >= 0 && y < int'(desc.height) && x >= 0 && x < int'(desc.width)) begin
            pixel        = y * int'(desc.width) + x;
            a_nans       = a_nans + pixel_nans[pixel];
            a_subnormals = a_subnormals + pixel_subnormals[pixel];
          end
        end
      end
    end
  end

  count_e4m3(desc.b_base, k_total(desc), desc.b_stride, desc.n, b_nans, b_subnormals);
  nans       = a_nans * n_tiles + b_nans * m_tiles;
  subnormals = a_subnormals * n_tiles + b_subnormals * m_tiles;
endfunction

// Submits a command that must complete OK. A negative saturation count is
// left to the model.
task automatic submit_numeric(input cmx_desc_t desc, input longint saturations = -1);
  numeric_expect_t wanted;
  wanted.slot        = int'(staged_tail[5:0]);
  wanted.saturations = saturations;
  wanted.zero_policy = desc.nan_policy;
  screen_counts(desc, wanted.nans, wanted.subnormals);
  if (saturations < 0) numeric_sat_known = 0;
  submit(desc, ST_OK);
  numeric_queue.push_back(wanted);
endtask

function automatic longint saturate32(input longint value);
  return (value > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : value;
endfunction

// Compares the entries and counters with the counts of the test itself
task automatic check_numeric();
  logic   [31:0] word           [4];
  logic   [ 7:0] flags;
  logic   [ 7:0] flags_expected;
  logic   [31:0] value;
  longint        nans;
  longint        subnormals;
  longint        saturations;

  wait_retired();
  nans        = 0;
  subnormals  = 0;
  saturations = 0;
  foreach (numeric_queue[i]) begin
    numeric_expect_t wanted;
    wanted = numeric_queue[i];
    for (int w = 0; w < 4; w++) read_entry_word(wanted.slot, w, word[w]);
    flags = word[0][15:8];
    flags_expected = '0;
    flags_expected[FlagNanZeroed] = wanted.zero_policy && wanted.nans != 0;
    flags_expected[FlagNanOut] = !wanted.zero_policy && wanted.nans != 0;
    flags_expected[FlagSaturated] = (wanted.saturations < 0) ? flags[FlagSaturated] :
        wanted.saturations != 0;

    if (word[0][7:0] != ST_OK)
      fail($sformatf("slot %0d: code %s", wanted.slot, code_name(int'(word[0][7:0]))));
    if (flags != flags_expected)
      fail($sformatf("slot %0d: flags %02x, expected %02x", wanted.slot, flags, flags_expected));
    if (longint'(word[1]) != saturate32(wanted.nans))
      fail($sformatf("slot %0d: NaN count %0d, expected %0d", wanted.slot, word[1], wanted.nans));
    if (longint'(word[2]) != saturate32(wanted.subnormals))
      fail($sformatf(
           "slot %0d: subnormal count %0d, expected %0d", wanted.slot, word[2], wanted.subnormals));
    if (wanted.saturations >= 0 && longint'(word[3]) != wanted.saturations)
      fail($sformatf(
           "slot %0d: saturation count %0d, expected %0d", wanted.slot, word[3], wanted.saturations
           ));
    nans += wanted.nans;
    subnormals += wanted.subnormals;
    saturations += (wanted.saturations < 0) ? 0 : wanted.saturations;
  end

  // counters run from reset, which comes just before every test
  reg_read(RegCntNans, value);
  if (longint'(value) != saturate32(nans))
    fail($sformatf("CNT_NANS is %0d, expected %0d", value, nans));
  reg_read(RegCntSubnormals, value);
  if (longint'(value) != saturate32(subnormals))
    fail($sformatf("CNT_SUBNORMALS is %0d, expected %0d", value, subnormals));
  if (numeric_sat_known) begin
    reg_read(RegCntSaturations, value);
    if (longint'(value) != saturations)
      fail($sformatf("CNT_SATURATIONS is %0d, expected %0d", value, saturations));
  end
  result_note =
      $sformatf(" nans=%0d subnormals=%0d saturations=%0d", nans, subnormals, saturations);
  if (!numeric_sat_known) result_note = {result_note, "+"};
  numeric_queue.delete();
endtask

// ============================================================================
// Operand and parameter builders
// ============================================================================
// Rewrites random elements of an E4M3 matrix as signed zeros, subnormals or NaNs
function automatic void sprinkle_e4m3(input longint base, input longint rows, input longint stride,
                                      input longint row_bytes, input int unsigned zero_pm,
                                      input int unsigned sub_pm, input int unsigned nan_pm);
  bit          [255:0] data;
  longint              beat;
  int unsigned         draw;
  for (longint r = 0; r < rows; r++) begin
    for (longint c = 0; c < row_bytes; c++) begin
      beat = base + r * stride + c / 32;
      if (c % 32 == 0) cmx_spad_peek(int'(beat), data);
      draw = $urandom_range(999, 0);
      if (draw < zero_pm) data[8*(c%32)+:8] = {1'($urandom), 7'h00};
      else if (draw < zero_pm + sub_pm)
        data[8*(c%32)+:8] = {1'($urandom), 4'h0, 3'($urandom_range(7, 1))};
      else if (draw < zero_pm + sub_pm + nan_pm) data[8*(c%32)+:8] = {1'($urandom), 7'h7F};
      if (c % 32 == 31 || c == row_bytes - 1) cmx_spad_poke(int'(beat), data);
    end
  end
endfunction

// Scale and shift that bring typical sums into the range of the output
function automatic void fp8_params(input cmx_desc_t desc);
  param_t params     [];
  int     scale_bits;
  int     shift;
  params = new[desc.n];
  foreach (params[i]) begin
    scale_bits = $urandom_range(15, 1);
    params[i].scale = shortint'($urandom_range((1 << scale_bits) - 1, 1 << (scale_bits - 1)));
    if ($urandom_range(1, 0)) params[i].scale = -params[i].scale;
    if (desc.out_fmt == OUT_I8) shift = scale_bits + $urandom_range(24, 12);
    else if ($urandom_range(7, 0) == 0) shift = $urandom_range(63, 0);
    else shift = scale_bits + $urandom_range(14, 0);
    params[i].shift = 6'((shift > 63) ? 63 : shift);
    params[i].bias = ($urandom_range(2, 0) == 0) ? 0 :
        int'($urandom_range((1 << $urandom_range(30, 1)) - 1, 0));
    if ($urandom_range(1, 0)) params[i].bias = -params[i].bias;
  end
  poke_params(desc.p_base, params);
endfunction

// A shape with edge tiles in both directions
function automatic int unsigned edge_size(input int unsigned max_tiles);
  int unsigned size;
  size = Dim * $urandom_range(max_tiles - 1, 0) + $urandom_range(Dim - 1, 1);
  return size;
endfunction

function automatic cmx_desc_t fp8_gemm(input int unsigned m, input int unsigned n,
                                       input int unsigned k, input int unsigned out_fmt,
                                       input bit zero_policy, input int unsigned nan_pm);
  cmx_desc_t desc;
  desc = make_gemm(m, n, k, IN_E4_E4, out_fmt, 0, $urandom_range(80, 0));
  desc.nan_policy = zero_policy;
  sprinkle_e4m3(desc.a_base, m, desc.a_stride, k, $urandom_range(100, 0), 0, nan_pm);
  sprinkle_e4m3(desc.b_base, k, desc.b_stride, n, $urandom_range(100, 0), $urandom_range(60, 0),
                nan_pm);
  fp8_params(desc);
  random_clamps(desc);
  return desc;
endfunction

function automatic cmx_desc_t fp8_conv(input int unsigned out_fmt, input bit zero_policy,
                                       input int unsigned nan_pm);
  cmx_desc_t desc;
  desc = make_conv(
      $urandom_range(
          9, 2
      ),
      $urandom_range(
          9, 2
      ),
      $urandom_range(
          40, 1
      ),
      $urandom_range(
          2 * Dim + 3, 1
      ),
      $urandom_range(
          3, 1
      ),
      $urandom_range(
          3, 1
      ),
      $urandom_range(
          2, 1
      ),
      $urandom_range(
          2, 1
      ),
      $urandom_range(
          2, 0
      ),
      $urandom_range(
          2, 0
      ),
      IN_E4_E4,
      out_fmt
  );
  desc.nan_policy = zero_policy;
  sprinkle_e4m3(desc.a_base, a_rows(desc), desc.a_stride, desc.w2.conv.ch, $urandom_range(100, 0),
                $urandom_range(60, 0), nan_pm);
  sprinkle_e4m3(desc.b_base, k_total(desc), desc.b_stride, desc.n, $urandom_range(100, 0),
                $urandom_range(60, 0), nan_pm);
  fp8_params(desc);
  random_clamps(desc);
  return desc;
endfunction

// ============================================================================
// Random FP8
// ============================================================================
task automatic test_fp8_rand();
  cmx_desc_t   desc;
  int unsigned k;
  int unsigned nan_pm;
  declare_checked(0, 16);
  engine_start(16'h0000);
  axil_gap_max = 6;
  for (int i = 0; i < 16; i++) begin
    if (i % 4 == 0) random_traffic();
    case ($urandom_range(
        3, 0
    ))
      0: nan_pm = 0;
      1: nan_pm = 1;
      2: nan_pm = 8;
      default: nan_pm = 40;
    endcase
    case ($urandom_range(
        4, 0
    ))
      0: k = $urandom_range(4, 1);
      1: k = 32 * $urandom_range(4, 1) + $urandom_range(2, 0) - 1;
      default: k = $urandom_range(200, 1);
    endcase
    if (i % 5 == 4) desc = fp8_conv($urandom_range(3, 0), 1'($urandom), nan_pm);
    else desc = fp8_gemm(edge_size(3), edge_size(3), k, $urandom_range(3, 0), 1'($urandom), nan_pm);
    submit_numeric(desc);
  end
  check_numeric();
endtask

// ============================================================================
// Every input and output format pair
// ============================================================================
task automatic test_fp8_formats();
  cmx_desc_t desc;
  declare_checked(4, 20);
  engine_start(16'h0000);
  vif.stall_a_pct = 10;
  vif.stall_b_pct = 10;
  for (int in_fmt = 0; in_fmt < 3; in_fmt++) begin
    for (int out_fmt = 0; out_fmt < 4; out_fmt++) begin
      if (in_fmt == IN_E4_E4) begin
        desc = fp8_gemm(edge_size(3), edge_size(3), $urandom_range(150, 1), out_fmt,
                        1'(out_fmt % 2), 5);
        submit_numeric(desc);
        desc = fp8_conv(out_fmt, 1'(out_fmt / 2), 5);
        submit_numeric(desc);
      end else begin
        desc = make_gemm(edge_size(3), edge_size(3), $urandom_range(150, 1), in_fmt, out_fmt);
        random_clamps(desc);
        submit_numeric(desc);
        desc = make_conv(
            $urandom_range(
                9, 2
            ),
            $urandom_range(
                9, 2
            ),
            $urandom_range(
                40, 1
            ),
            edge_size(
                2
            ),
            $urandom_range(
                3, 1
            ),
            $urandom_range(
                3, 1
            ),
            $urandom_range(
                2, 1
            ),
            $urandom_range(
                2, 1
            ),
            $urandom_range(
                2, 0
            ),
            $urandom_range(
                2, 0
            ),
            in_fmt,
            out_fmt
        );
        submit_numeric(desc);
      end
    end
  end
  check_numeric();
endtask

// Eight rows, 64 deep and 1,024 columns wide with distinct parameters
task automatic test_fp32_wide();
  cmx_desc_t desc;
  declare_checked(0, 3);
  engine_start(16'h0000);
  desc = fp8_gemm(8, 1024, 64, OUT_FP32, 1'b0, 0);
  desc.clamp_lo_en = 1'b0;
  desc.clamp_hi_en = 1'b0;
  submit_numeric(desc);
  desc = make_gemm(8, 1024, 64, IN_I8_I8, OUT_FP32);
  submit_numeric(desc);
  desc = make_gemm(8, 1024, 64, IN_I8_I4, OUT_BF16);
  submit_numeric(desc);
  check_numeric();
endtask

// ============================================================================
// Rows and columns of NaNs
// ============================================================================
task automatic test_fp8_nan_rows();
  cmx_desc_t   desc;
  int          out_fmts[] = '{OUT_I8, OUT_FP32};
  int unsigned row;
  declare_checked(0, 12);
  engine_start(16'h0000);
  for (int policy = 0; policy < 2; policy++) begin
    foreach (out_fmts[i]) begin
      // one A row of NaNs across several beats, on an edge tile
      desc = fp8_gemm(Dim + 3, 2 * Dim + 1, 100, out_fmts[i], 1'(policy), 0);
      row  = $urandom_range(Dim + 2, 0);
      set_row(desc.a_base, desc.a_stride, row, 100, (i % 2 == 0) ? 8'h7F : 8'hFF);
      submit_numeric(desc);

      // every A row NaN, and one B column of NaNs
      desc = fp8_gemm(Dim - 1, Dim + 2, 33, out_fmts[i], 1'(policy), 0);
      for (int r = 0; r < int'(desc.m); r++) set_row(desc.a_base, desc.a_stride, r, 33, 8'hFF);
      submit_numeric(desc);

      desc = fp8_gemm(2 * Dim, Dim + 1, 40, out_fmts[i], 1'(policy), 0);
      set_column(desc.b_base, desc.b_stride, 40, Dim, 8'h7F);
      submit_numeric(desc);
    end
  end
  check_numeric();
endtask

// ============================================================================
// Rounding, ties, subnormals and E4M3 saturation
// ============================================================================
typedef struct {
  int bias;
  int shift;
  bit saturates;
} round_case_t;

// INT8 saturation is computed, because [-128, 127] is not symmetric under a
// negative scale
function automatic bit int8_saturates(input int bias, input shortint scale,
                                      input logic [5:0] shift);
  longint product;
  longint floor;
  longint remainder;
  longint half;
  longint result;
  product = longint'(bias) * longint'(scale);
  floor   = product >>> shift;
  result  = floor;
  if (shift != 0) begin
    remainder = product - (floor <<< shift);
    half      = longint'(1) <<< (shift - 1);
    if (remainder > half || (remainder == half && floor[0])) result = floor + 1;
  end
  return result > 127 || result < -128;
endfunction

// Each case is the value bias x 2^-shift in output units. The cases with a
// low bit below a tie catch a conversion that rounds twice.
function automatic void round_cases(input int unsigned out_fmt, output round_case_t cases[$]);
  cases.delete();
  case (out_fmt)
    OUT_I8: begin
      cases.push_back('{5, 1, 0});
      cases.push_back('{7, 1, 0});
      cases.push_back('{-5, 1, 0});
      cases.push_back('{-7, 1, 0});
      cases.push_back('{127, 0, 0});
      cases.push_back('{128, 0, 1});
      cases.push_back('{253, 1, 0});
      cases.push_back('{255, 1, 1});
      cases.push_back('{-256, 1, 0});
      cases.push_back('{-257, 1, 0});
      cases.push_back('{-259, 1, 1});
      cases.push_back('{(1 << 20) - 1, 20, 0});
      cases.push_back('{3 << 19, 20, 0});
      cases.push_back('{32'h7FFF_FFFF, 25, 0});
      cases.push_back('{32'h7FFF_FFFF, 24, 1});
      cases.push_back('{32'h8000_0000, 24, 0});
      cases.push_back('{32'h8000_0000, 23, 1});
    end
    OUT_E4M3: begin
      cases.push_back('{448, 0, 0});
      cases.push_back('{456, 0, 0});
      cases.push_back('{463, 0, 0});
      cases.push_back('{464, 0, 0});
      cases.push_back('{465, 0, 1});
      cases.push_back('{(464 << 20) + 1, 20, 1});
      cases.push_back('{(464 << 20) - 1, 20, 0});
      cases.push_back('{479, 0, 1});
      cases.push_back('{480, 0, 1});
      cases.push_back('{1000000, 0, 1});
      cases.push_back('{32'h7FFF_FFFF, 4, 1});
      cases.push_back('{-448, 0, 0});
      cases.push_back('{-464, 0, 0});
      cases.push_back('{-465, 0, 1});
      cases.push_back('{-(464 << 20) - 1, 20, 1});
      cases.push_back('{32'h8000_0000, 10, 1});
      cases.push_back('{17, 0, 0});
      cases.push_back('{19, 0, 0});
      cases.push_back('{1, 7, 0});
      cases.push_back('{1, 10, 0});
      cases.push_back('{-1, 10, 0});
      cases.push_back('{3, 11, 0});
      cases.push_back('{5, 10, 0});
      cases.push_back('{7, 10, 0});
      cases.push_back('{15, 10, 0});
      cases.push_back('{-15, 10, 0});
      cases.push_back('{0, 0, 0});
      cases.push_back('{1, 30, 0});
      cases.push_back('{(1 << 30) + (1 << 26), 30, 0});
      cases.push_back('{(1 << 30) + (1 << 26) + 1, 30, 0});
      cases.push_back('{(1 << 30) + (3 << 26), 30, 0});
      cases.push_back('{(1 << 30) + (1 << 26) + 1, 36, 0});
      cases.push_back('{(1 << 30) + 1, 40, 0});
      cases.push_back('{-(1 << 30) - 1, 40, 0});
    end
    OUT_BF16: begin
      cases.push_back('{255, 0, 0});
      cases.push_back('{257, 0, 0});
      cases.push_back('{259, 0, 0});
      cases.push_back('{511, 0, 0});
      cases.push_back('{-257, 0, 0});
      cases.push_back('{(1 << 20) + (1 << 12), 0, 0});
      cases.push_back('{(1 << 20) + (1 << 12) + 1, 0, 0});
      cases.push_back('{(1 << 20) + (3 << 12), 0, 0});
      cases.push_back('{257, 20, 0});
      cases.push_back('{1, 63, 0});
      cases.push_back('{3, 63, 0});
      cases.push_back('{-1, 40, 0});
      cases.push_back('{32'h7FFF_FFFF, 4, 0});
      cases.push_back('{32'h8000_0000, 4, 0});
      cases.push_back('{0, 0, 0});
      cases.push_back('{(1 << 30) + (1 << 22), 30, 0});
      cases.push_back('{(1 << 30) + (1 << 22) + 1, 30, 0});
      cases.push_back('{-(1 << 30) - (1 << 22) - 1, 55, 0});
    end
    default: begin
      cases.push_back('{(1 << 24) + 1, 0, 0});
      cases.push_back('{(1 << 24) + 3, 0, 0});
      cases.push_back('{(1 << 25) + 1, 0, 0});
      cases.push_back('{(1 << 25) + 2, 0, 0});
      cases.push_back('{(1 << 25) + 3, 0, 0});
      cases.push_back('{(1 << 25) + 6, 0, 0});
      cases.push_back('{-(1 << 24) - 1, 0, 0});
      cases.push_back('{(1 << 24) + 1, 5, 0});
      cases.push_back('{32'h7FFF_FFFF, 4, 0});
      cases.push_back('{32'h7FFF_FFFF, 40, 0});
      cases.push_back('{32'h8000_0001, 9, 0});
      cases.push_back('{1, 63, 0});
      cases.push_back('{-3, 63, 0});
      cases.push_back('{0, 0, 0});
      cases.push_back('{(1 << 30) + (1 << 6), 63, 0});
      cases.push_back('{(1 << 30) + (1 << 6) + 1, 63, 0});
      cases.push_back('{(1 << 30) + (3 << 6), 63, 0});
    end
  endcase
endfunction

// Operands give a zero sum, so each column converts its own bias. E4M3
// inputs use a scale of 2^14. For float outputs the shift then drops by 4 to
// undo the 2^-18 LSB, and for INT8 it grows by 14 to undo the scale.
task automatic test_float_round();
  cmx_desc_t   desc;
  round_case_t cases      [                                           $];
  param_t      params     [                                          ];
  int          out_fmts   [] = '{OUT_I8, OUT_E4M3, OUT_BF16, OUT_FP32};
  int unsigned saturating;
  declare_checked(2, 14);
  engine_start(16'h0000);

  foreach (out_fmts[f]) begin
    round_cases(out_fmts[f], cases);
    for (int variant = 0; variant < 4; variant++) begin
      if (variant < 2) desc = make_gemm(Dim + 1, cases.size(), 1, IN_I8_I8, out_fmts[f]);
      else desc = fp8_gemm(Dim + 1, cases.size(), 1, out_fmts[f], 1'(variant % 2), 0);
      desc.clamp_lo_en = 1'b0;
      desc.clamp_hi_en = 1'b0;
      set_row(desc.b_base, desc.b_stride, 0, cases.size(), 8'h00);

      params     = new[cases.size()];
      saturating = 0;
      foreach (cases[i]) begin
        params[i].bias  = cases[i].bias;
        params[i].shift = 6'(cases[i].shift);
        params[i].scale = (variant < 2) ? 16'sd1 : 16'sd16384;
        if (variant % 2 == 1) params[i].scale = -params[i].scale;
        if (variant >= 2 && out_fmts[f] == OUT_I8) begin
          params[i].shift = 6'(cases[i].shift + 14);
        end else if (variant >= 2 && cases[i].shift >= 4) begin
          params[i].shift = 6'(cases[i].shift - 4);
        end else if (variant >= 2) begin
          params[i].bias  = cases[i].bias <<< (4 - cases[i].shift);
          params[i].shift = 6'd0;
        end
        if (out_fmts[f] == OUT_I8)
          saturating += int8_saturates(params[i].bias, params[i].scale, params[i].shift);
        else saturating += cases[i].saturates;
      end
      poke_params(desc.p_base, params);
      submit_numeric(desc, longint'(saturating) * desc.m);
    end
  end
  check_numeric();
endtask

// ============================================================================
// INT4 extremes
// ============================================================================
// A rows are -128, 127, alternating and random. B columns cycle through -8,
// 7, alternating along K and random nibbles.
function automatic cmx_desc_t int4_extreme(input int unsigned k, input bit b_shared,
                                           input int unsigned out_fmt);
  cmx_desc_t       desc;
  beat_t           data;
  logic      [3:0] nibble;
  param_t          params [];
  int              shift;

  // built by hand, because a K of 65,536 only fits with a B stride of zero
  desc           = '0;
  desc.opcode    = OP_GEMM;
  desc.in_fmt    = IN_I8_I4;
  desc.out_fmt   = 2'(out_fmt);
  desc.m         = 13'd4;
  desc.n         = 13'(Dim + 3);
  desc.w2.gemm.k = 17'(k);
  desc.a_stride  = 12'(a_row_beats(desc));
  desc.b_stride  = b_shared ? 12'd0 : 12'd1;
  desc.c_stride  = 12'(c_row_beats(desc));
  desc.a_base    = 16'(alloc(a_end(desc)));
  desc.b_base    = 16'(alloc(b_end(desc)));
  desc.c_base    = 16'(alloc(c_end(desc)));
  desc.p_base    = 16'(alloc(p_beats(desc)));
  poke_random(desc.c_base, c_end(desc) - desc.c_base);
  for (int r = 0; r < 4; r++) begin
    for (longint c = 0; c < a_row_beats(desc); c++) begin
      for (int y = 0; y < 32; y++) begin
        case (r)
          0: data[8*y+:8] = 8'h80;
          1: data[8*y+:8] = 8'h7F;
          2: data[8*y+:8] = (y % 2 == 0) ? 8'h80 : 8'h7F;
          default: data[8*y+:8] = 8'($urandom);
        endcase
      end
      cmx_spad_poke(int'(desc.a_base + r * desc.a_stride + c), data);
    end
  end
  for (longint row = 0; row < (b_shared ? 1 : longint'(k)); row++) begin
    data = random_beat();
    for (int n = 0; n < int'(desc.n); n++) begin
      case (n % 4)
        0: nibble = 4'h8;
        1: nibble = 4'h7;
        2: nibble = (row % 2 == 0) ? 4'h8 : 4'h7;
        default: nibble = 4'($urandom);
      endcase
      data[4*n+:4] = nibble;
    end
    cmx_spad_poke(int'(desc.b_base + row * desc.b_stride), data);
  end

  // INT8 shifts undo the scale, and in odd columns also the width of the sum
  params = new[desc.n];
  foreach (params[i]) begin
    shift = (i % 2 == 0) ? 0 : 10 + clog2_int(k) + $urandom_range(3, 0);
    params[i].bias = (i % 3 == 0) ? 32'h7FFF_FFFF : (i % 3 == 1) ? 32'h8000_0000 : 0;
    params[i].scale = (i % 4 < 2) ? 16'sd1 : -16'sd32768;
    params[i].shift =
        6'((out_fmt == OUT_I8) ? shift + ((i % 4 < 2) ? 0 : 15) : $urandom_range(40, 0));
  end
  poke_params(desc.p_base, params);
  return desc;
endfunction

task automatic test_int4_extremes();
  declare_checked(2, 4);
  engine_start(16'h0000);
  vif.stall_b_pct = 15;
  for (int out_fmt = 0; out_fmt < 4; out_fmt++) submit_numeric(int4_extreme(4096, 0, out_fmt));
  submit_numeric(int4_extreme(65536, 1, OUT_I8));
  submit_numeric(int4_extreme(65536, 1, OUT_FP32));
  check_numeric();
endtask

// ============================================================================
// Largest E4M3 sums
// ============================================================================
// 448 x 448 over K = 65,536 is 49 x 2^46 LSB, near the top of the
// accumulator. Even columns convert it unshifted and saturate in INT8 and
// E4M3. Odd columns shift by 46, which brings INT8 back to +-49.
task automatic test_fp8_maxacc();
  cmx_desc_t desc;
  elem_t     top;
  beat_t     data;
  param_t    params      [];
  int        out_fmts    [] = '{OUT_I8, OUT_E4M3, OUT_BF16, OUT_FP32};
  longint    saturations;
  declare_checked(0, 4);
  engine_start(16'h0000);
  top.kind   = ELEM_CONST;
  top.value  = 8'h7E;
  top.nan_pm = 0;
  top.sub_pm = 0;

  foreach (out_fmts[f]) begin
    desc            = '0;
    desc.opcode     = OP_GEMM;
    desc.in_fmt     = IN_E4_E4;
    desc.out_fmt    = 2'(out_fmts[f]);
    desc.nan_policy = 1'(f % 2);
    desc.m          = 13'(Dim - 1);
    desc.n          = 13'(Dim);
    desc.w2.gemm.k  = 17'd65536;
    desc.a_stride   = 12'd0;
    desc.b_stride   = 12'd0;
    desc.c_stride   = 12'(c_row_beats(desc));
    desc.a_base     = 16'(alloc(a_end(desc)));
    desc.b_base     = 16'(alloc(b_end(desc)));
    desc.c_base     = 16'(alloc(c_end(desc)));
    desc.p_base     = 16'(alloc(p_beats(desc)));
    fill_matrix(desc.a_base, 1, 0, 65536, top);
    data = random_beat();
    for (int n = 0; n < int'(desc.n); n++) data[8*n+:8] = (n % 4 < 2) ? 8'h7E : 8'hFE;
    cmx_spad_poke(int'(desc.b_base), data);
    poke_random(desc.c_base, c_end(desc) - desc.c_base);

    params = new[desc.n];
    foreach (params[i]) begin
      params[i].bias  = (i % 3 == 0) ? 32'h7FFF_FFFF : (i % 3 == 1) ? 32'h8000_0000 : 0;
      params[i].scale = (i % 5 == 0) ? -16'sd1 : 16'sd1;
      params[i].shift = (i % 2 == 0) ? 6'd0 : 6'd46;
    end
    poke_params(desc.p_base, params);
    saturations = 0;
    if (out_fmts[f] == OUT_I8 || out_fmts[f] == OUT_E4M3)
      saturations = longint'(desc.m) * ((desc.n + 1) / 2);
    submit_numeric(desc, saturations);
  end
  check_numeric();
endtask
