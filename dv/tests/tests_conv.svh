// ============================================================================
// tests_conv.svh : implicit-GEMM convolution tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
typedef struct {
  int unsigned height;
  int unsigned width;
  int unsigned ch;
  int unsigned n;
  int unsigned kh;
  int unsigned kw;
  int unsigned stride;
  int unsigned dilation;
  int unsigned pad_top;
  int unsigned pad_left;
  int unsigned ow;
  int unsigned m;
  int unsigned in_fmt;
  int unsigned out_fmt;
  int unsigned nan_pm;
  int unsigned sub_pm;
  int unsigned guard;
  int          b_stride;
} conv_shape_t;

function automatic conv_shape_t conv_shape(
    input int unsigned height, input int unsigned width, input int unsigned ch,
    input int unsigned n, input int unsigned kh, input int unsigned kw,
    input int unsigned stride = 1, input int unsigned dilation = 1, input int unsigned pad_top = 0,
    input int unsigned pad_left = 0);
  conv_shape_t shape;
  shape.height   = height;
  shape.width    = width;
  shape.ch       = ch;
  shape.n        = n;
  shape.kh       = kh;
  shape.kw       = kw;
  shape.stride   = stride;
  shape.dilation = dilation;
  shape.pad_top  = pad_top;
  shape.pad_left = pad_left;
  shape.ow       = 0;
  shape.m        = 0;
  shape.in_fmt   = IN_I8_I8;
  shape.out_fmt  = OUT_I8;
  shape.nan_pm   = 0;
  shape.sub_pm   = 0;
  shape.guard    = 0;
  shape.b_stride = -1;
  return shape;
endfunction

// Output size for the same padding on both sides of each axis
function automatic int unsigned conv_fit(input int unsigned size, input int unsigned kernel,
                                         input int unsigned stride, input int unsigned dilation,
                                         input int unsigned pad);
  int span;
  span = int'(size) + 2 * int'(pad) - (int'(dilation) * (int'(kernel) - 1) + 1);
  if (span < 0) return 1;
  return int'(span) / int'(stride) + 1;
endfunction

// Allocates and fills a CONV. A zero ow or m takes the padded image size, a
// negative b_stride a random one. A nonzero guard leaves that many beats free
// on each side of the input.
function automatic cmx_desc_t conv_build(input conv_shape_t shape);
  cmx_desc_t   desc;
  int unsigned ow;
  int unsigned m;
  longint      a_span;
  int unsigned a_space;

  ow = shape.ow;
  if (ow == 0) ow = conv_fit(shape.width, shape.kw, shape.stride, shape.dilation, shape.pad_left);
  m = shape.m;
  if (m == 0)
    m = ow * conv_fit(shape.height, shape.kh, shape.stride, shape.dilation, shape.pad_top);
  if (m > 4096) m = (4096 / ow) * ow;
  if (m == 0) m = 4096;

  desc             = '0;
  desc.opcode      = OP_CONV;
  desc.in_fmt      = 2'(shape.in_fmt);
  desc.out_fmt     = 2'(shape.out_fmt);
  desc.nan_policy  = 1'($urandom);
  desc.m           = 13'(m);
  desc.n           = 13'(shape.n);
  desc.w2.conv.ch  = 13'(shape.ch);
  desc.w2.conv.ow  = 13'(ow);
  desc.height      = 13'(shape.height);
  desc.width       = 13'(shape.width);
  desc.kh          = 3'(shape.kh);
  desc.kw          = 3'(shape.kw);
  desc.conv_stride = 3'(shape.stride);
  desc.dilation    = 3'(shape.dilation);
  desc.pad_top     = 3'(shape.pad_top);
  desc.pad_left    = 3'(shape.pad_left);
  desc.a_stride    = 12'(pad_stride(a_row_beats(desc)));
  desc.b_stride    = 12'(pad_stride(b_row_beats(desc)));
  desc.c_stride    = 12'(pad_stride(c_row_beats(desc)));
  if (shape.b_stride >= 0) desc.b_stride = 12'(shape.b_stride);

  // regions
  a_span      = a_end(desc);
  a_space     = alloc(a_span + 2 * longint'(shape.guard));
  desc.a_base = 16'(a_space + shape.guard);
  desc.b_base = 16'(alloc(b_end(desc)));
  desc.c_base = 16'(alloc(c_end(desc)));
  desc.p_base = 16'(alloc(p_beats(desc)));

  // contents
  fill_matrix(desc.a_base, a_rows(desc), desc.a_stride, shape.ch, elem_for(
              shape.in_fmt, shape.nan_pm, shape.sub_pm));
  fill_matrix(desc.b_base, k_total(desc), desc.b_stride, ceil_div(
              longint'(shape.n) * b_bits(shape.in_fmt), 8), elem_for(
              shape.in_fmt, shape.nan_pm, shape.sub_pm));
  poke_random(desc.c_base, c_end(desc) - desc.c_base);
  fill_params(desc);
  return desc;
endfunction

function automatic cmx_desc_t conv_make(
    input int unsigned height, input int unsigned width, input int unsigned ch,
    input int unsigned n, input int unsigned kh, input int unsigned kw,
    input int unsigned stride = 1, input int unsigned dilation = 1, input int unsigned pad_top = 0,
    input int unsigned pad_left = 0, input int unsigned ow = 0, input int unsigned m = 0);
  conv_shape_t shape;
  shape    = conv_shape(height, width, ch, n, kh, kw, stride, dilation, pad_top, pad_left);
  shape.ow = ow;
  shape.m  = m;
  return conv_build(shape);
endfunction

function automatic longint pixel_beat(input cmx_desc_t desc, input longint y, input longint x,
                                      input longint group = 0);
  return longint'(desc.a_base) + (y * desc.width + x) * desc.a_stride + group;
endfunction

function automatic void set_pixel_byte(input cmx_desc_t desc, input int y, input int x, input int c,
                                       input logic [7:0] value);
  poke_byte(pixel_beat(desc, y, x, c / 32), c % 32, value);
endfunction

// Waits for every command, checks its results and reuses the scratchpad
task automatic conv_recycle();
  wait_retired();
  compare_results();
  alloc_range(16'h0040, 16'hFFC0);
endtask

// ============================================================================
// Kernel sizes and channel counts
// ============================================================================
task automatic test_conv_kernels();
  conv_shape_t shape;
  declare_checked(8, 0);
  engine_start(16'h0000);

  // 1 x 1, 3 x 3, 7 x 7
  submit(conv_make(5, 6, 32, Dim + 3, 1, 1));
  submit(conv_make(7, 7, 3, Dim, 3, 3, 1, 1, 1, 1));
  submit(conv_make(9, 8, 40, 2 * Dim + 1, 7, 7, 1, 1, 3, 3));
  submit(conv_make(7, 7, 5, 3, 7, 7));
  conv_recycle();

  // asymmetric kernels
  submit(conv_make(6, 9, 16, Dim - 1, 1, 7, 1, 1, 0, 3));
  submit(conv_make(9, 6, 9, Dim + 2, 7, 1, 1, 1, 3, 0));
  submit(conv_make(8, 8, 33, Dim, 2, 5, 1, 1, 1, 2));
  conv_recycle();

  // K = 4 x 4 x 4096 = 65,536, the largest reduction, over one weight row
  shape = conv_shape(4, 4, 4096, Dim, 4, 4);
  shape.b_stride = 0;
  submit(conv_build(shape));
  conv_recycle();
endtask

task automatic test_conv_channels();
  int channels[] = '{1, 3, 31, 32, 33, 40, 64, 65, 96};
  declare_checked(18, 0);
  engine_start(16'h0000);
  foreach (channels[i]) begin
    submit(conv_make(6, 5, channels[i], Dim + 1 + i, 3, 3, 1, 1, 1, 1));
    submit(conv_make(4, 7, channels[i], 2 * Dim - i, 1, 2, 2, 1, 0, 1));
    if (i % 3 == 2) conv_recycle();
  end
  conv_recycle();
endtask

// ============================================================================
// Stride, dilation and padding
// ============================================================================
task automatic test_conv_strides();
  declare_checked(19, 0);
  engine_start(16'h0000);

  // every stride with every dilation
  for (int stride = 1; stride <= 4; stride++) begin
    for (int dilation = 1; dilation <= 4; dilation++) begin
      submit(conv_make(13, 11, 5, Dim + stride, 3, 3, stride, dilation, dilation, dilation));
    end
    conv_recycle();
  end

  // large kernels at the largest steps
  submit(conv_make(20, 19, 4, Dim, 7, 7, 4, 2, 3, 3));
  submit(conv_make(16, 16, 2, 3, 5, 3, 3, 4, 7, 7));
  submit(conv_make(9, 10, 40, Dim + 1, 2, 2, 4, 3, 0, 0));
  conv_recycle();
endtask

task automatic test_conv_padding();
  int unsigned oh;
  int unsigned ow;
  declare_checked(21, 0);
  engine_start(16'h0000);

  // every top and left padding
  for (int pad = 0; pad <= 7; pad++) begin
    submit(conv_make(6, 7, 7, Dim, 3, 3, 1, 1, pad, 7 - pad));
    submit(conv_make(5, 5, 3, Dim + 1, 5, 4, 2, 1, pad, pad));
  end
  conv_recycle();

  // windows that run off the bottom and right of the image
  ow = conv_fit(8, 3, 1, 1, 0) + 3;
  oh = conv_fit(8, 3, 1, 1, 0) + 3;
  submit(conv_make(8, 8, 12, Dim, 3, 3, 1, 1, 0, 0, ow, oh * ow));
  ow = conv_fit(9, 3, 2, 2, 1) + 2;
  submit(conv_make(9, 9, 40, Dim + 3, 3, 3, 2, 2, 1, 1, ow, 7 * ow));
  submit(conv_make(5, 6, 3, 2 * Dim, 7, 7, 1, 1, 2, 1, 9, 80));

  // padding larger than the kernel reach gives rows of bias only
  submit(conv_make(4, 4, 8, Dim, 1, 1, 1, 1, 7, 7, 11, 11 * 11));
  submit(conv_make(3, 3, 32, 5, 3, 3, 1, 2, 7, 6, 10, 100));
  conv_recycle();
endtask

// ============================================================================
// Output shapes
// ============================================================================
task automatic test_conv_shapes();
  declare_checked(11, 0);
  engine_start(16'h0000);

  // OW that does not divide M, and M off the DIM grid
  submit(conv_make(8, 7, 6, Dim, 3, 3, 1, 1, 1, 1, 7, 7 * 5 + 3));
  submit(conv_make(10, 10, 20, Dim + 1, 3, 3, 1, 1, 1, 1, 10, 3 * Dim + 5));
  submit(conv_make(12, 5, 4, 2 * Dim + 3, 2, 2, 1, 1, 0, 0, 3, 4 * Dim - 1));
  submit(conv_make(6, 9, 3, Dim, 3, 3, 2, 1, 1, 1, 4, 17));
  conv_recycle();

  // single pixels, rows and columns
  submit(conv_make(1, 1, 40, Dim + 2, 1, 1));
  submit(conv_make(1, 12, 8, 1, 1, 3, 1, 1, 0, 1));
  submit(conv_make(12, 1, 8, 3, 3, 1, 1, 1, 1, 0));
  submit(conv_make(7, 7, 16, 1, 3, 3, 1, 1, 0, 0, 1, 1));
  submit(conv_make(7, 7, 16, Dim, 3, 3, 1, 1, 1, 1, 1, 2 * Dim + 1));
  conv_recycle();

  // OW wider than the image and M past the last output row
  submit(conv_make(3, 4, 5, Dim, 2, 2, 1, 1, 1, 1, 9, 33));
  submit(conv_make(6, 6, 10, 4 * Dim + 1, 3, 3, 1, 1, 1, 1, 6, 36));
  conv_recycle();
endtask

// ============================================================================
// INT4 weights and FP8 inputs
// ============================================================================
task automatic test_conv_int4();
  conv_shape_t shape;
  int          columns[] = '{1, 2, 3, 2 * Dim + 1, 70};
  declare_checked(6, 2);
  engine_start(16'h0000);
  foreach (columns[i]) begin
    shape = conv_shape(7, 6, (i % 2 == 0) ? 40 : 3, columns[i], 3, 3, 1 + i % 2, 1, 1, 1);
    shape.in_fmt = IN_I8_I4;
    submit(conv_build(shape));
  end
  shape        = conv_shape(9, 9, 32, 2 * Dim + 3, 1, 1, 2, 1, 0, 0);
  shape.in_fmt = IN_I8_I4;
  submit(conv_build(shape));
  shape         = conv_shape(6, 6, 17, Dim + 1, 3, 3, 1, 2, 2, 2);
  shape.in_fmt  = IN_I8_I4;
  shape.out_fmt = OUT_FP32;
  submit(conv_build(shape));
  shape         = conv_shape(5, 5, 64, 33, 7, 7, 1, 1, 3, 3);
  shape.in_fmt  = IN_I8_I4;
  shape.out_fmt = OUT_BF16;
  submit(conv_build(shape));
  conv_recycle();
endtask

task automatic test_conv_fp8();
  conv_shape_t shape;
  cmx_desc_t   desc;
  declare_checked(0, 9);
  engine_start(16'h0000);

  // every output format with subnormal inputs
  for (int out_fmt = 0; out_fmt < 4; out_fmt++) begin
    shape         = conv_shape(7, 8, 40, Dim + 3, 3, 3, 1 + out_fmt % 2, 1, 1, 1);
    shape.in_fmt  = IN_E4_E4;
    shape.out_fmt = out_fmt;
    shape.sub_pm  = 40;
    desc          = conv_build(shape);
    random_clamps(desc);
    submit(desc);
  end
  conv_recycle();

  // a NaN pixel under each policy, and a NaN byte past C that is not an element
  for (int policy = 0; policy < 2; policy++) begin
    for (int out_fmt = 0; out_fmt < 4; out_fmt += 3) begin
      shape           = conv_shape(6, 6, 20, 2 * Dim + 1, 3, 3, 1, 1, 1, 1);
      shape.in_fmt    = IN_E4_E4;
      shape.out_fmt   = out_fmt;
      shape.sub_pm    = 20;
      desc            = conv_build(shape);
      desc.nan_policy = 1'(policy);
      set_pixel_byte(desc, 3, 2, 7, 8'h7F);
      set_pixel_byte(desc, 0, 5, 25, 8'hFF);
      submit(desc);
    end
  end

  // random NaNs with a dilated, strided 7 x 7 kernel
  shape         = conv_shape(14, 13, 9, Dim + 1, 7, 7, 2, 2, 5, 4);
  shape.in_fmt  = IN_E4_E4;
  shape.out_fmt = OUT_BF16;
  shape.nan_pm  = 2;
  shape.sub_pm  = 30;
  submit(conv_build(shape));
  conv_recycle();
endtask

// ============================================================================
// Validation of CONV fields
// ============================================================================
task automatic test_conv_validation();
  cmx_desc_t         desc;
  logic      [255:0] bits;
  int                image_bad[] = '{0, 4097, 8191};
  int                step_bad [] = '{0, 5, 6, 7};

  declare_checked(0, 0);
  engine_start(16'h0000);
  ring_only = 1;

  // kernel, stride and dilation
  desc = base_conv();
  desc.kh = 3'd0;
  expect_code(desc, ST_BAD_DIM);
  desc = base_conv();
  desc.kw = 3'd0;
  expect_code(desc, ST_BAD_DIM);
  foreach (step_bad[i]) begin
    desc = base_conv();
    desc.conv_stride = 3'(step_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc = base_conv();
    desc.dilation = 3'(step_bad[i]);
    expect_code(desc, ST_BAD_DIM);
  end

  // image, output and channel sizes
  foreach (image_bad[i]) begin
    desc = base_conv();
    desc.height = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc = base_conv();
    desc.width = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc = base_conv();
    desc.w2.conv.ow = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc = base_conv();
    desc.w2.conv.ch = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc   = base_conv();
    desc.m = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc   = base_conv();
    desc.n = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
  end

  // derived K just above the limit: 3 x 6 x 3641 = 65,538 and 7 x 7 x 1338
  desc            = base_conv();
  desc.kh         = 3'd3;
  desc.kw         = 3'd6;
  desc.w2.conv.ch = 13'd3641;
  desc.a_stride   = 12'd114;
  expect_code(desc, ST_BAD_DIM);
  desc            = base_conv();
  desc.kh         = 3'd7;
  desc.kw         = 3'd7;
  desc.w2.conv.ch = 13'd1338;
  desc.a_stride   = 12'd42;
  expect_code(desc, ST_BAD_DIM);

  // K of exactly 65,536 passes the dimension check and fails on the pixel stride
  desc            = base_conv();
  desc.height     = 13'd1;
  desc.width      = 13'd1;
  desc.kh         = 3'd4;
  desc.kw         = 3'd4;
  desc.w2.conv.ch = 13'd4096;
  desc.a_stride   = 12'd127;
  desc.b_stride   = 12'd0;
  expect_code(desc, ST_BAD_REGION);

  // pixel stride below ceil(C / 32)
  desc = base_conv();
  desc.w2.conv.ch = 13'd32;
  desc.a_stride = 12'd0;
  expect_code(desc, ST_BAD_REGION);
  desc = base_conv();
  desc.w2.conv.ch = 13'd33;
  desc.a_stride = 12'd1;
  expect_code(desc, ST_BAD_REGION);
  desc = base_conv();
  desc.w2.conv.ch = 13'd96;
  desc.a_stride = 12'd2;
  expect_code(desc, ST_BAD_REGION);

  // input region one beat past the end, and ends that wrap 16 bits
  desc = base_conv();
  desc.a_stride = 12'd3;
  desc.a_base = 16'(SpadBeats - (a_end(desc) - desc.a_base) + 1);
  expect_code(desc, ST_BAD_REGION);
  desc          = base_conv();
  desc.height   = 13'd256;
  desc.width    = 13'd256;
  desc.a_stride = 12'd1;
  expect_code(desc, ST_BAD_REGION);
  desc          = base_conv();
  desc.height   = 13'd16;
  desc.width    = 13'd16;
  desc.a_stride = 12'd256;
  expect_code(desc, ST_BAD_REGION);
  desc          = base_conv();
  desc.height   = 13'd4096;
  desc.width    = 13'd4096;
  desc.a_stride = 12'd4095;
  expect_code(desc, ST_BAD_REGION);

  // weight, output and parameter regions sized from the derived K
  desc = base_conv();
  desc.b_base = 16'(SpadBeats - (b_end(desc) - desc.b_base) + 1);
  expect_code(desc, ST_BAD_REGION);
  desc            = base_conv();
  desc.height     = 13'd1;
  desc.width      = 13'd1;
  desc.kh         = 3'd4;
  desc.kw         = 3'd4;
  desc.w2.conv.ch = 13'd4096;
  desc.a_stride   = 12'd128;
  desc.b_stride   = 12'd1;
  expect_code(desc, ST_BAD_REGION);
  desc = base_conv();
  desc.c_base = 16'(SpadBeats - (c_end(desc) - desc.c_base) + 1);
  expect_code(desc, ST_BAD_REGION);
  desc = base_conv();
  desc.c_stride = 12'd0;
  expect_code(desc, ST_BAD_REGION);
  desc = base_conv();
  desc.p_base = 16'(SpadBeats - p_beats(desc) + 1);
  expect_code(desc, ST_BAD_REGION);

  // overlaps, where in_place never permits a CONV
  desc          = base_conv();
  desc.in_place = 1'b1;
  desc.n        = 13'(Dim);
  desc.c_base   = desc.a_base;
  desc.c_stride = desc.a_stride;
  expect_code(desc, ST_BAD_OVERLAP);
  desc          = base_conv();
  desc.in_place = 1'b1;
  desc.n        = 13'd1;
  desc.c_base   = desc.a_base + 16'd20;
  expect_code(desc, ST_BAD_OVERLAP);
  desc          = base_conv();
  desc.c_base   = desc.a_base;
  desc.c_stride = desc.a_stride;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_conv();
  desc.c_base = 16'h1FC1;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_conv();
  desc.c_base = 16'h208F;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_conv();
  desc.c_base = 16'h3FC4;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_conv();
  desc.c_base = 16'h0020;
  expect_code(desc, ST_BAD_OVERLAP);

  // precedence between CONV codes
  bits = base_conv();
  bits[64+13] = 1'b1;
  desc = cmx_desc_t'(bits);
  desc.kh = 3'd0;
  expect_code(desc, ST_BAD_RESERVED);
  desc        = base_conv();
  desc.in_fmt = 2'd3;
  desc.kw     = 3'd0;
  expect_code(desc, ST_BAD_FORMAT);
  desc = base_conv();
  desc.dilation = 3'd0;
  desc.a_base = 16'hFFFF;
  expect_code(desc, ST_BAD_DIM);
  desc = base_conv();
  desc.w2.conv.ch = 13'd40;
  desc.a_stride = 12'd1;
  desc.c_base = 16'h2000;
  expect_code(desc, ST_BAD_REGION);

  flush_codes();
  ring_only = 0;
endtask

// Input, weight and output regions that end exactly at the scratchpad end
task automatic test_conv_region_end();
  cmx_desc_t desc;
  longint    span;
  declare_checked(4, 0);
  engine_start(16'h0000);
  alloc_range(16'h0040, 16'hC000);

  // input
  desc = conv_make(5, 6, 40, Dim + 1, 3, 3, 1, 1, 1, 1);
  desc.a_stride = 12'd3;
  span = a_end(desc) - desc.a_base;
  desc.a_base = 16'(SpadBeats - span);
  fill_matrix(desc.a_base, a_rows(desc), desc.a_stride, 40, elem_for(IN_I8_I8));
  submit(desc, ST_OK);
  wait_retired();
  desc.a_base = desc.a_base + 1;
  submit(desc, ST_BAD_REGION);
  wait_retired();

  // weights
  desc = conv_make(4, 4, 3, Dim, 3, 3, 1, 1, 1, 1);
  desc.b_stride = 12'd1;
  span = b_end(desc) - desc.b_base;
  desc.b_base = 16'(SpadBeats - span);
  fill_matrix(desc.b_base, k_total(desc), 1, Dim, elem_for(IN_I8_I8));
  submit(desc, ST_OK);
  wait_retired();
  desc.b_base = desc.b_base + 1;
  submit(desc, ST_BAD_REGION);
  wait_retired();

  // output
  desc = conv_make(4, 5, 8, Dim + 2, 2, 2, 1, 1, 0, 0);
  desc.c_stride = 12'(c_row_beats(desc));
  span = c_end(desc) - desc.c_base;
  desc.c_base = 16'(SpadBeats - span);
  poke_random(desc.c_base, span);
  submit(desc, ST_OK);
  wait_retired();
  desc.c_base = desc.c_base + 1;
  submit(desc, ST_BAD_REGION);
  wait_retired();

  // in_place without an overlap changes nothing
  desc = conv_make(5, 5, 8, Dim, 3, 3, 1, 1, 1, 1);
  desc.in_place = 1'b1;
  submit(desc, ST_OK);
  wait_retired();
endtask

// ============================================================================
// Read errors on input pixels
// ============================================================================
// Marks every beat of the guard bands around the input, where an engine that
// fetched padding would read.
function automatic void mark_guards(input cmx_desc_t desc, input int unsigned guard,
                                    inout int marked[$]);
  longint lo;
  longint hi;
  lo = longint'(desc.a_base) - guard;
  hi = a_end(desc);
  for (longint b = 0; b < guard; b++) begin
    cmx_spad_set_bad(int'(lo + b), 1);
    cmx_spad_set_bad(int'(hi + b), 1);
    marked.push_back(int'(lo + b));
    marked.push_back(int'(hi + b));
  end
endfunction

// Covers every pixel that a window reaches outside the image, at the widest
// pixel stride that conv_build draws.
function automatic int unsigned guard_beats(input conv_shape_t shape);
  return (8 * (shape.width + 1) + 8) * int'(ceil_div(shape.ch, 32) + 2);
endfunction

// Tiles whose rows read input pixel (y, x), counted over every n tile
function automatic int unsigned tiles_reading(input cmx_desc_t desc, input int y, input int x);
  bit tile_hit[int];
  int out_y;
  int out_x;
  for (int m = 0; m < int'(desc.m); m++) begin
    out_y = m / int'(desc.w2.conv.ow);
    out_x = m % int'(desc.w2.conv.ow);
    for (int kh = 0; kh < int'(desc.kh); kh++) begin
      for (int kw = 0; kw < int'(desc.kw); kw++) begin
        if (out_y * int'(desc.conv_stride) - int'(desc.pad_top) + kh * int'(desc.dilation) == y &&
            out_x * int'(desc.conv_stride) - int'(desc.pad_left) + kw * int'(desc.dilation) == x)
          tile_hit[m/int'(Dim)] = 1;
      end
    end
  end
  return tile_hit.num() * int'(ceil_div(desc.n, Dim));
endfunction

task automatic expect_suppressed(input int slot, input int unsigned tiles);
  logic [31:0] word;
  reg_read(RegStatusTable + 12'(16 * slot), word);
  if (word[31:16] != 16'(tiles))
    fail($sformatf(
         "slot %0d suppressed %0d tiles, the pixel is read by %0d", slot, word[31:16], tiles));
endtask

function automatic void mark_beat(input longint beat, inout int marked[$]);
  cmx_spad_set_bad(int'(beat), 1);
  marked.push_back(int'(beat));
endfunction

task automatic test_conv_read_error();
  conv_shape_t shape;
  cmx_desc_t   desc;
  int          marked[$];
  int          slot;
  int unsigned tiles [2];

  declare_checked(3, 0);
  engine_start(16'h0000);
  slot        = int'(staged_tail[5:0]);

  // one channel group of a middle pixel poisons only the tiles around it
  shape       = conv_shape(9, 9, 40, 2 * Dim + 1, 3, 3, 1, 1, 1, 1);
  shape.guard = guard_beats(shape);
  desc        = conv_build(shape);
  mark_guards(desc, shape.guard, marked);
  mark_beat(pixel_beat(desc, 4, 4, 1), marked);
  if (desc.a_stride > 2) mark_beat(pixel_beat(desc, 2, 7, 2), marked);
  tiles[0] = tiles_reading(desc, 4, 4);
  submit(desc, ST_READ_ERROR);

  // the corner pixel under padding, stride and dilation
  shape       = conv_shape(10, 10, 8, Dim + 2, 3, 3, 2, 2, 2, 2);
  shape.guard = guard_beats(shape);
  desc        = conv_build(shape);
  mark_guards(desc, shape.guard, marked);
  mark_beat(pixel_beat(desc, 0, 0), marked);
  tiles[1] = tiles_reading(desc, 0, 0);
  submit(desc, ST_READ_ERROR);

  // padding, rows past the image and skipped pixels read nothing
  shape       = conv_shape(6, 6, 16, Dim, 3, 3, 1, 1, 7, 7);
  shape.ow    = 16;
  shape.m     = 16 * 14;
  shape.guard = guard_beats(shape);
  desc        = conv_build(shape);
  mark_guards(desc, shape.guard, marked);
  submit(desc, ST_OK);
  shape       = conv_shape(8, 8, 32, Dim + 1, 1, 1, 2, 1, 0, 0);
  shape.guard = guard_beats(shape);
  desc        = conv_build(shape);
  mark_guards(desc, shape.guard, marked);
  mark_beat(pixel_beat(desc, 1, 1), marked);
  mark_beat(pixel_beat(desc, 4, 5), marked);
  mark_beat(pixel_beat(desc, 7, 7), marked);
  submit(desc, ST_OK);
  conv_recycle();
  expect_suppressed(slot, tiles[0]);
  expect_suppressed(slot + 1, tiles[1]);
  foreach (marked[i]) cmx_spad_set_bad(marked[i], 0);
  marked.delete();

  // the last pixel, a weight row and FP8 inputs, under stalls
  random_traffic();
  shape         = conv_shape(7, 9, 35, Dim + 5, 3, 3, 1, 1, 1, 1);
  shape.guard   = guard_beats(shape);
  shape.in_fmt  = IN_E4_E4;
  shape.out_fmt = OUT_FP32;
  shape.sub_pm  = 20;
  desc          = conv_build(shape);
  mark_guards(desc, shape.guard, marked);
  mark_beat(pixel_beat(desc, 6, 8, a_row_beats(desc) - 1), marked);
  submit(desc, ST_READ_ERROR);
  desc = conv_make(6, 6, 12, 2 * Dim + 1, 3, 3, 1, 1, 1, 1);
  mark_beat(longint'(desc.b_base) + (k_total(desc) - 1) * desc.b_stride + b_row_beats(desc) - 1,
            marked);
  submit(desc, ST_READ_ERROR);
  submit(conv_make(6, 6, 12, Dim, 3, 3), ST_OK);
  wait_retired();

  foreach (marked[i]) cmx_spad_set_bad(marked[i], 0);
endtask

// ============================================================================
// Random shapes
// ============================================================================
function automatic cmx_desc_t random_conv_shape();
  conv_shape_t shape;
  cmx_desc_t   desc;
  longint      cost;
  longint      k;
  longint      pixels;
  int unsigned fit;
  shape = conv_shape(
      $urandom_range(
          16, 1
      ),
      $urandom_range(
          16, 1
      ),
      ($urandom_range(
          3, 0
      ) == 0) ? $urandom_range(
          96, 33
      ) : $urandom_range(
          32, 1
      ),
      $urandom_range(
          3 * Dim, 1
      ),
      ($urandom_range(
          3, 0
      ) == 0) ? $urandom_range(
          7, 4
      ) : $urandom_range(
          3, 1
      ),
      ($urandom_range(
          3, 0
      ) == 0) ? $urandom_range(
          7, 4
      ) : $urandom_range(
          3, 1
      ),
      $urandom_range(
          4, 1
      ),
      ($urandom_range(
          2, 0
      ) == 0) ? $urandom_range(
          4, 2
      ) : 1,
      $urandom_range(
          7, 0
      ),
      $urandom_range(
          7, 0)
  );
  shape.in_fmt = ($urandom_range(3, 0) == 0) ? $urandom_range(2, 1) : IN_I8_I8;
  shape.out_fmt = ($urandom_range(1, 0) == 0) ? $urandom_range(3, 1) : OUT_I8;
  if (shape.in_fmt == IN_E4_E4) begin
    shape.nan_pm = $urandom_range(3, 0);
    shape.sub_pm = 20;
  end

  // output width and pixel count from the image, or drawn freely
  fit = conv_fit(shape.width, shape.kw, shape.stride, shape.dilation, shape.pad_left);
  case ($urandom_range(
      2, 0
  ))
    0: shape.ow = 0;
    1: shape.ow = fit + $urandom_range(3, 0);
    default: shape.ow = $urandom_range(20, 1);
  endcase
  if (shape.ow != 0 && $urandom_range(1, 0) == 0) shape.m = $urandom_range(6 * Dim, 1);

  // bound the run length to about 40,000 wavefronts
  pixels = shape.m;
  if (pixels == 0)
    pixels = ((shape.ow == 0) ? fit : shape.ow) * conv_fit(
        shape.height, shape.kh, shape.stride, shape.dilation, shape.pad_top
    );
  k = longint'(shape.kh) * shape.kw * shape.ch;
  cost = ceil_div(pixels, Dim) * ceil_div(shape.n, Dim) * k;
  if (cost > 40000) begin
    if (shape.ow == 0) shape.ow = fit;
    shape.n = Dim;
    shape.m = int'(40000 / k) * Dim;
    if (shape.m > pixels) shape.m = pixels;
    if (shape.m == 0) shape.m = 1;
  end

  desc = conv_build(shape);
  if ($urandom_range(2, 0) == 0) random_clamps(desc);
  return desc;
endfunction

task automatic test_conv_sweep();
  engine_start(16'h0000);
  axil_gap_max = 5;
  for (int i = 0; i < 24; i++) begin
    if (i % 6 == 0) random_traffic();
    if (i % 8 == 7) conv_recycle();
    submit(random_conv_shape());
  end
  conv_recycle();
  declare_checked(staged_int, staged_fp8);
endtask
