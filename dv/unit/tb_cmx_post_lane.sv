// ============================================================================
// tb_cmx_post_lane.sv : post-processing lane against the C model
// ============================================================================
module tb_cmx_post_lane;
  import cmx_pkg::*;

  localparam cmx_cfg_t Cfg = cmx_cfg(8);
  localparam int unsigned AccWidth = Cfg.acc_width;
  localparam int unsigned RandomBatches = 400;
  localparam int unsigned BatchLength = 48;

  localparam int unsigned InE4M3 = int'(IN_E4_E4);
  localparam int unsigned OutI8 = int'(OUT_I8);
  localparam int unsigned OutE4M3 = int'(OUT_E4M3);
  localparam int unsigned OutFp32 = int'(OUT_FP32);

  import "DPI-C" function int cmx_ref_post(
    input longint acc,
    input int nan,
    input int bias,
    input int scale,
    input int shift,
    input int in_fmt,
    input int out_fmt,
    input int clamp_lo_en,
    input int clamp_lo,
    input int clamp_hi_en,
    input int clamp_hi,
    output int sat
  );

  // ==========================================================================
  // Stimulus types
  // ==========================================================================
  typedef struct {
    int unsigned in_fmt;
    int unsigned out_fmt;
    bit          clamp_lo_en;
    int          clamp_lo;
    bit          clamp_hi_en;
    int          clamp_hi;
  } fields_t;

  typedef struct {
    longint acc;
    bit     nan;
    int     bias;
    int     scale;
    int     shift;
  } element_t;

  typedef struct {
    int unsigned data;
    bit          sat;
    bit          nan;
    element_t    element;
  } expect_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                  clk;
  logic                  rst_n;
  logic                  flush;
  logic                  en;
  logic                  in_valid;
  logic [  AccWidth-1:0] in_acc;
  logic                  in_nan;
  logic [          31:0] in_bias;
  logic [          15:0] in_scale;
  logic [           5:0] in_shift;
  logic [           1:0] in_fmt;
  logic [           1:0] out_fmt;
  logic                  clamp_lo_en;
  logic [ClampWidth-1:0] clamp_lo;
  logic                  clamp_hi_en;
  logic [ClampWidth-1:0] clamp_hi;
  logic                  out_valid;
  logic [          31:0] out_data;
  logic                  out_sat;
  logic                  out_nan;

  cmx_post_lane #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .en         (en),
      .in_valid   (in_valid),
      .in_acc     (in_acc),
      .in_nan     (in_nan),
      .in_bias    (in_bias),
      .in_scale   (in_scale),
      .in_shift   (in_shift),
      .in_fmt     (in_fmt),
      .out_fmt    (out_fmt),
      .clamp_lo_en(clamp_lo_en),
      .clamp_lo   (clamp_lo),
      .clamp_hi_en(clamp_hi_en),
      .clamp_hi   (clamp_hi),
      .out_valid  (out_valid),
      .out_data   (out_data),
      .out_sat    (out_sat),
      .out_nan    (out_nan)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  expect_t     expected      [$];
  int unsigned passed;
  int unsigned failed;
  int unsigned en_percent;
  int unsigned valid_percent;
  fields_t     current;

  function automatic expect_t reference(fields_t fields, element_t element);
    expect_t result;
    int      sat;
    result.data = cmx_ref_post(
        element.acc,
        int'(element.nan),
        element.bias,
        element.scale,
        element.shift,
        fields.in_fmt,
        fields.out_fmt,
        int'(fields.clamp_lo_en),
        fields.clamp_lo,
        int'(fields.clamp_hi_en),
        fields.clamp_hi,
        sat
    );
    result.sat = (sat != 0);
    result.nan = element.nan;
    result.element = element;
    return result;
  endfunction

  task automatic check_output();
    expect_t want;
    if (expected.size() == 0) begin
      failed++;
      $display("FAIL unexpected output %08h", out_data);
      return;
    end
    want = expected.pop_front();
    if (out_data == want.data && out_sat == want.sat && out_nan == want.nan) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display(
            "FAIL fmt %0d->%0d clamp %0d:%0d %0d:%0d acc %0d nan %0d bias %0d scale %0d shift %0d",
            current.in_fmt, current.out_fmt, current.clamp_lo_en, current.clamp_lo,
            current.clamp_hi_en, current.clamp_hi, want.element.acc, want.element.nan,
            want.element.bias, want.element.scale, want.element.shift);
        $display("     got %08h sat %0d nan %0d, want %08h sat %0d nan %0d", out_data, out_sat,
                 out_nan, want.data, want.sat, want.nan);
      end
    end
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================
  task automatic apply_fields(fields_t fields);
    current     = fields;
    in_fmt      = 2'(fields.in_fmt);
    out_fmt     = 2'(fields.out_fmt);
    clamp_lo_en = fields.clamp_lo_en;
    clamp_lo    = ClampWidth'(fields.clamp_lo);
    clamp_hi_en = fields.clamp_hi_en;
    clamp_hi    = ClampWidth'(fields.clamp_hi);
  endtask

  // Inputs change and outputs are checked on the falling edge. An element is
  // taken, and an output leaves, at a rising edge with en high.
  task automatic run_batch(fields_t fields, element_t elements[$], int flush_at = -1);
    int unsigned sent = 0;
    int unsigned cycle = 0;
    apply_fields(fields);
    while (sent < elements.size() || expected.size() != 0) begin
      @(negedge clk);
      flush = (cycle == flush_at);
      en = ($urandom_range(99) < en_percent);
      in_valid = (sent < elements.size()) && ($urandom_range(99) < valid_percent);
      if (flush) begin
        expected.delete();
        in_valid = 1'b0;
      end else if (en && out_valid) begin
        check_output();
      end
      if (in_valid) begin
        in_acc   = AccWidth'(elements[sent].acc);
        in_nan   = elements[sent].nan;
        in_bias  = elements[sent].bias;
        in_scale = 16'(elements[sent].scale);
        in_shift = 6'(elements[sent].shift);
      end else begin
        in_acc   = AccWidth'($urandom);
        in_nan   = 1'($urandom);
        in_bias  = $urandom;
        in_scale = 16'($urandom);
        in_shift = 6'($urandom);
      end
      if (in_valid && en) begin
        expected.push_back(reference(fields, elements[sent]));
        sent++;
      end
      cycle++;
    end
    @(negedge clk);
    flush = 1'b0;
    en    = 1'b1;
    in_valid = 1'b0;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic element_t make_element(longint acc, int bias, int scale, int shift,
                                            bit nan = 1'b0);
    element_t element;
    element.acc   = acc;
    element.bias  = bias;
    element.scale = scale;
    element.shift = shift;
    element.nan   = nan;
    return element;
  endfunction

  function automatic fields_t make_fields(int unsigned in_format, int unsigned out_format,
                                          bit lo_en = 1'b0, int lo = 0, bit hi_en = 1'b0,
                                          int hi = 0);
    fields_t fields;
    fields.in_fmt      = in_format;
    fields.out_fmt     = out_format;
    fields.clamp_lo_en = lo_en;
    fields.clamp_lo    = lo;
    fields.clamp_hi_en = hi_en;
    fields.clamp_hi    = hi;
    return fields;
  endfunction

  function automatic longint random_signed(int unsigned bits);
    longint value;
    value = longint'({$urandom, $urandom});
    if (bits < 64) begin
      value = value <<< (64 - bits);
      value = value >>> (64 - bits);
    end
    return value;
  endfunction

  function automatic int random_scale();
    case ($urandom_range(
        9
    ))
      0: return 1;
      1: return -1;
      2: return 32767;
      3: return -32768;
      4: return 0;
      default: return int'(random_signed($urandom_range(1, 16)));
    endcase
  endfunction

  function automatic element_t random_element();
    element_t    element;
    int unsigned acc_bits;
    int unsigned scale_bits;
    int          shift;
    acc_bits      = $urandom_range(1, AccWidth);
    element.acc   = random_signed(acc_bits);
    element.bias  = int'(random_signed($urandom_range(1, 32)));
    element.scale = random_scale();
    element.nan   = ($urandom_range(19) == 0);
    scale_bits    = $urandom_range(1, 16);
    if ($urandom_range(1) == 0) begin
      shift = int'(acc_bits + scale_bits) - int'($urandom_range(0, 16));
      element.shift = (shift < 0) ? 0 : (shift > 63) ? 63 : shift;
    end else begin
      element.shift = $urandom_range(63);
    end
    return element;
  endfunction

  function automatic int random_bound();
    case ($urandom_range(
        3
    ))
      0: return int'(random_signed(16));
      1: return $urandom_range(0, 300) - 150;
      2: return 0;
      default: return int'(random_signed($urandom_range(1, 8)));
    endcase
  endfunction

  function automatic fields_t random_fields();
    return make_fields(
        $urandom_range(
            2
        ),
        $urandom_range(
            3
        ),
        1'($urandom),
        random_bound(),
        1'($urandom),
        random_bound()
    );
  endfunction

  // ==========================================================================
  // Directed corners
  // ==========================================================================
  localparam longint AccMax = (64'sd1 <<< (AccWidth - 1)) - 1;
  localparam longint AccMin = -(64'sd1 <<< (AccWidth - 1));
  localparam int BiasMax = 32'sh7FFF_FFFF;
  localparam int BiasMin = -32'sh8000_0000;

  task automatic run_int8_corners();
    element_t elements[$];
    // saturation boundaries
    elements.push_back(make_element(127, 0, 1, 0));
    elements.push_back(make_element(128, 0, 1, 0));
    elements.push_back(make_element(-128, 0, 1, 0));
    elements.push_back(make_element(-129, 0, 1, 0));
    elements.push_back(make_element(0, 0, 1, 0));
    // ties to even
    elements.push_back(make_element(255, 0, 1, 1));
    elements.push_back(make_element(253, 0, 1, 1));
    elements.push_back(make_element(-255, 0, 1, 1));
    elements.push_back(make_element(-257, 0, 1, 1));
    elements.push_back(make_element(5, 0, 1, 1));
    elements.push_back(make_element(7, 0, 1, 1));
    elements.push_back(make_element(-3, 0, 1, 1));
    elements.push_back(make_element(3, 0, 1, 2));
    elements.push_back(make_element(24, 0, 1, 4));
    elements.push_back(make_element(40, 0, 1, 4));
    // extreme shifts and operands
    elements.push_back(make_element(AccMax, BiasMax, 32767, 63));
    elements.push_back(make_element(AccMin, BiasMin, -32768, 63));
    elements.push_back(make_element(AccMin, BiasMin, 32767, 63));
    elements.push_back(make_element(AccMax, BiasMax, 1, 0));
    elements.push_back(make_element(AccMin, BiasMin, 1, 0));
    elements.push_back(make_element(AccMin, BiasMin, -32768, 0));
    elements.push_back(make_element(AccMax, BiasMax, 32767, 62));
    elements.push_back(make_element(-1, 0, 1, 63));
    // NaN sticky
    elements.push_back(make_element(1000, 0, 1, 0, 1'b1));
    run_batch(make_fields(0, OutI8), elements);
    elements.delete();

    // clamp bounds, including crossed and out-of-range bounds
    for (int value = -12; value <= 12; value += 3) begin
      elements.push_back(make_element(longint'(value), 0, 1, 0));
    end
    elements.push_back(make_element(9, 0, 1, 1));
    elements.push_back(make_element(11, 0, 1, 1));
    run_batch(make_fields(0, OutI8, 1'b1, -5, 1'b1, 6), elements);
    run_batch(make_fields(0, OutI8, 1'b1, 10, 1'b1, 5), elements);
    run_batch(make_fields(0, OutI8, 1'b1, 200, 1'b0, 0), elements);
    run_batch(make_fields(0, OutI8, 1'b0, 0, 1'b1, -300), elements);
    run_batch(make_fields(0, OutI8, 1'b1, 0, 1'b1, 0), elements);
  endtask

  task automatic run_float_corners();
    element_t elements[$];
    // E4M3 largest finite value, its tie and the first saturating values
    elements.push_back(make_element(448, 0, 1, 0));
    elements.push_back(make_element(464, 0, 1, 0));
    elements.push_back(make_element(465, 0, 1, 0));
    elements.push_back(make_element(480, 0, 1, 0));
    elements.push_back(make_element(-464, 0, 1, 0));
    elements.push_back(make_element(-465, 0, 1, 0));
    elements.push_back(make_element(929, 0, 1, 1));
    elements.push_back(make_element(928, 0, 1, 1));
    // E4M3 subnormals, ties and signed zeros
    elements.push_back(make_element(1, 0, 1, 9));
    elements.push_back(make_element(1, 0, 1, 10));
    elements.push_back(make_element(3, 0, 1, 11));
    elements.push_back(make_element(-1, 0, 1, 10));
    elements.push_back(make_element(-1, 0, 1, 63));
    elements.push_back(make_element(7, 0, 1, 9));
    elements.push_back(make_element(15, 0, 1, 10));
    elements.push_back(make_element(0, 0, 1, 0));
    elements.push_back(make_element(5, -5, 1, 0));
    // wide significands
    elements.push_back(make_element(257, 0, 1, 0));
    elements.push_back(make_element(511, 0, 1, 0));
    elements.push_back(make_element((64'sd1 <<< 24) + 1, 0, 1, 0));
    elements.push_back(make_element((64'sd1 <<< 24) + 3, 0, 1, 0));
    elements.push_back(make_element(AccMax, BiasMax, 32767, 0));
    elements.push_back(make_element(AccMin, BiasMin, -32768, 0));
    elements.push_back(make_element(AccMin, BiasMin, 32767, 63));
    elements.push_back(make_element(1000, 0, 1, 0, 1'b1));
    for (int out_format = OutE4M3; out_format <= OutFp32; out_format++) begin
      run_batch(make_fields(0, out_format), elements);
      run_batch(make_fields(InE4M3, out_format), elements);
    end
    elements.delete();

    // E4M3 input scaling: 448 and 464 at an LSB of 2^-18
    elements.push_back(make_element(64'sd448 <<< 18, 0, 1, 0));
    elements.push_back(make_element(64'sd464 <<< 18, 0, 1, 0));
    elements.push_back(make_element((64'sd464 <<< 18) + 1, 0, 1, 0));
    elements.push_back(make_element(64'sd1 <<< 9, 0, 1, 0));
    run_batch(make_fields(InE4M3, OutE4M3), elements);
    elements.delete();

    // float clamps, applied to the exact quotient
    elements.push_back(make_element(-5, 0, 1, 1));
    elements.push_back(make_element(13, 0, 1, 2));
    elements.push_back(make_element(12, 0, 1, 2));
    elements.push_back(make_element(11, 0, 1, 2));
    elements.push_back(make_element(-9, 0, 1, 2));
    elements.push_back(make_element(-8, 0, 1, 2));
    for (int out_format = OutE4M3; out_format <= OutFp32; out_format++) begin
      run_batch(make_fields(0, out_format, 1'b1, -2, 1'b1, 3), elements);
      run_batch(make_fields(0, out_format, 1'b1, 4, 1'b1, -3), elements);
      run_batch(make_fields(0, out_format, 1'b1, 0, 1'b0, 0), elements);
      run_batch(make_fields(InE4M3, out_format, 1'b1, -1000, 1'b1, 1000), elements);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    fields_t  fields;
    element_t elements[$];
    int       seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed        = 0;
    failed        = 0;
    en_percent    = 100;
    valid_percent = 100;
    rst_n         = 1'b0;
    flush         = 1'b0;
    en            = 1'b1;
    in_valid      = 1'b0;
    apply_fields(make_fields(0, OutI8));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // directed, streaming then with stalls and bubbles
    run_int8_corners();
    run_float_corners();
    en_percent    = 70;
    valid_percent = 80;
    run_int8_corners();
    run_float_corners();

    // random fields and operands
    for (int batch = 0; batch < RandomBatches; batch++) begin
      en_percent    = (batch % 4 == 0) ? 100 : $urandom_range(40, 100);
      valid_percent = (batch % 4 == 1) ? 100 : $urandom_range(30, 100);
      fields        = random_fields();
      elements.delete();
      for (int index = 0; index < BatchLength; index++) elements.push_back(random_element());
      run_batch(fields, elements, (batch % 10 == 7) ? $urandom_range(5, 40) : -1);
    end

    // reset in mid-stream, then an element in the first cycle after it
    en_percent    = 100;
    valid_percent = 100;
    fields        = make_fields(0, OutI8);
    apply_fields(fields);
    @(negedge clk);
    in_valid = 1'b1;
    in_acc   = AccWidth'(64'd77);
    repeat (3) @(negedge clk);
    rst_n    = 1'b0;
    in_valid = 1'b0;
    @(negedge clk);
    if (out_valid) begin
      failed++;
      $display("FAIL output valid during reset");
    end
    rst_n = 1'b1;
    elements.delete();
    elements.push_back(make_element(100, 1, 1, 0));
    run_batch(fields, elements);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
