// ============================================================================
// tb_cmx_vec_stats.sv : statistics path against an exact C reference
// ============================================================================
module tb_cmx_vec_stats;

  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  localparam cmx_vec_cfg_t Cfg = CmxVecCfgDefault;
  localparam int unsigned RandomCommands = 60;
  localparam int unsigned WatchdogCycles = 2_000_000;

  // FP32 constants
  localparam logic [31:0] Log2e = 32'h3FB8_AA3B;
  localparam logic [31:0] Eps1e5 = 32'h3727_C5AC;
  localparam logic [31:0] EpsSubnormal = 32'h0000_0400;

  import "DPI-C" function void stats_ref_command(
    input int op,
    input int fmt,
    input int nan_policy,
    input int scale_bits,
    input int eps_bits,
    input int len
  );
  import "DPI-C" function void stats_ref_row_start();
  import "DPI-C" function void stats_ref_element(
    input int j,
    input int raw,
    input int err
  );
  import "DPI-C" function void stats_ref_row_end(
    output int err,
    output int nan_row,
    output int empty,
    output longint a,
    output longint b,
    output int nans,
    output int subnormals,
    output int zeroed
  );

  // Value mixes for generated rows
  typedef enum int {
    MIX_PLAIN,     // moderate finite values
    MIX_WIDE,      // any finite value, subnormals and zeros
    MIX_SPECIAL,   // a share of NaN and infinities
    MIX_RISING,    // SOFTMAX t rising along the row
    MIX_CONSTANT,  // one value
    MIX_HUGE,      // 1.5 x 2^127 of either sign
    MIX_NEG_INF,   // all -inf after the scale
    MIX_EDGE_NAN,  // a NaN at element 0 or the last element
    MIX_OFFSET     // values far from zero with a small spread
  } mix_e;

  typedef struct {
    cmx_vec_desc_t desc;
    mix_e          mix;
    int unsigned   err_percent;
    int            abort_row;    // -1 for none
  } command_t;

  typedef struct {
    logic        err;
    logic        nan_row;
    logic        empty;
    logic [63:0] a;
    logic [63:0] b;
    logic [3:0]  opcode;
    int unsigned row;
  } expect_t;

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  logic                                 flush;
  cmx_vec_desc_t                        cmd;
  logic                                 cmd_start;

  logic                                 tag_valid_a;
  logic                                 tag_ready_a;
  cmx_vec_tag_t                         tag_a;
  logic                                 beat_valid_a;
  logic                                 beat_ready_a;
  cmx_rd_rsp_t                          beat_a;
  logic                                 slice_valid_a;
  cmx_vec_slice_t                       slice_a;
  logic           [               31:0] nan_count;
  logic           [               31:0] subnormal_count;
  logic                                 nan_zeroed;

  logic                                 sums_valid;
  cmx_vec_sums_t                        sums;
  logic                                 ready_valid;
  logic                                 ready_err;
  logic                                 stats_valid;
  cmx_vec_stats_t                       stats;
  logic                                 stats_pop;

  // The B instance takes the same streams behind a random credit, plus
  // parameter beats, and must give the same slices
  logic                                 tag_valid_b;
  logic                                 tag_ready_b;
  cmx_vec_tag_t                         tag_b;
  logic                                 beat_valid_b;
  logic                                 beat_ready_b;
  cmx_rd_rsp_t                          beat_b;
  logic                                 emit_allow_b;
  logic                                 slice_valid_b;
  cmx_vec_slice_t                       slice_b;
  logic                                 param_valid_b;
  logic           [VecBeatIdxWidth-1:0] param_word_b;
  logic           [       BeatBits-1:0] param_data_b;
  logic                                 param_err_b;
  // verilator lint_off UNUSEDSIGNAL
  logic           [               31:0] nan_count_b;
  logic           [               31:0] subnormal_count_b;
  logic                                 nan_zeroed_b;
  logic                                 param_valid_a;
  logic           [VecBeatIdxWidth-1:0] param_word_a;
  logic           [       BeatBits-1:0] param_data_a;
  logic                                 param_err_a;
  // verilator lint_on UNUSEDSIGNAL

  cmx_vec_unpack #(
      .Cfg  (Cfg),
      .Count(1)
  ) u_unpack (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cmd            (cmd),
      .cmd_start      (cmd_start),
      .tag_valid      (tag_valid_a),
      .tag_ready      (tag_ready_a),
      .tag            (tag_a),
      .beat_valid     (beat_valid_a),
      .beat_ready     (beat_ready_a),
      .beat           (beat_a),
      .emit_allow     (1'b1),
      .slice_valid    (slice_valid_a),
      .slice          (slice_a),
      .param_valid    (param_valid_a),
      .param_word     (param_word_a),
      .param_data     (param_data_a),
      .param_err      (param_err_a),
      .nan_count      (nan_count),
      .subnormal_count(subnormal_count),
      .nan_zeroed     (nan_zeroed)
  );

  cmx_vec_stats #(
      .Cfg(Cfg)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cmd        (cmd),
      .slice_valid(slice_valid_a),
      .slice      (slice_a),
      .sums_valid (sums_valid),
      .sums       (sums)
  );

  cmx_vec_rowmath #(
      .Cfg(Cfg)
  ) u_rowmath (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cmd        (cmd),
      .cmd_start  (cmd_start),
      .sums_valid (sums_valid),
      .sums       (sums),
      .ready_valid(ready_valid),
      .ready_err  (ready_err),
      .stats_valid(stats_valid),
      .stats      (stats),
      .stats_pop  (stats_pop)
  );

  cmx_vec_unpack #(
      .Cfg  (Cfg),
      .Count(0)
  ) u_unpack_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cmd            (cmd),
      .cmd_start      (cmd_start),
      .tag_valid      (tag_valid_b),
      .tag_ready      (tag_ready_b),
      .tag            (tag_b),
      .beat_valid     (beat_valid_b),
      .beat_ready     (beat_ready_b),
      .beat           (beat_b),
      .emit_allow     (emit_allow_b),
      .slice_valid    (slice_valid_b),
      .slice          (slice_b),
      .param_valid    (param_valid_b),
      .param_word     (param_word_b),
      .param_data     (param_data_b),
      .param_err      (param_err_b),
      .nan_count      (nan_count_b),
      .subnormal_count(subnormal_count_b),
      .nan_zeroed     (nan_zeroed_b)
  );

  // ==========================================================================
  // Stream drivers
  // ==========================================================================
  // Each stream behaves as a FIFO head: once shown, an entry stays until it
  // is taken.
  cmx_vec_tag_t   tag_queue_a     [$];
  cmx_rd_rsp_t    beat_queue_a    [$];
  cmx_vec_tag_t   tag_queue_b     [$];
  cmx_rd_rsp_t    beat_queue_b    [$];
  cmx_vec_slice_t slices_a        [$];
  cmx_vec_slice_t slices_b        [$];
  cmx_vec_tag_t   param_tags      [$];
  cmx_rd_rsp_t    param_beats     [$];
  expect_t        expected        [$];
  logic           ready_errs      [$];

  int unsigned    tag_rate;
  int unsigned    beat_rate;
  int unsigned    pop_rate;
  int unsigned    credit_rate;
  bit             shown_tag_a;
  bit             shown_beat_a;
  bit             shown_tag_b;
  bit             shown_beat_b;
  logic           pop_enable;
  int unsigned    errors;
  int unsigned    rows_checked;
  int unsigned    values_checked;
  int unsigned    slices_compared;
  int unsigned    params_checked;
  int unsigned    rows_started;
  int unsigned    rows_popped;
  int unsigned    cycles;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL tb_cmx_vec_stats: %s (cycle %0d)", what, cycles);
  endtask

  always @(posedge clk) begin
    cycles++;
    if (!rst_n || flush) begin
      shown_tag_a  = 0;
      shown_beat_a = 0;
      shown_tag_b  = 0;
      shown_beat_b = 0;
    end else begin
      if (tag_valid_a && tag_ready_a) begin
        void'(tag_queue_a.pop_front());
        shown_tag_a = 0;
      end
      if (beat_valid_a && beat_ready_a) begin
        void'(beat_queue_a.pop_front());
        shown_beat_a = 0;
      end
      if (tag_valid_b && tag_ready_b) begin
        void'(tag_queue_b.pop_front());
        shown_tag_b = 0;
      end
      if (beat_valid_b && beat_ready_b) begin
        void'(beat_queue_b.pop_front());
        shown_beat_b = 0;
      end
    end
    if (tag_queue_a.size() != 0 && $urandom_range(99) < tag_rate) shown_tag_a = 1;
    if (beat_queue_a.size() != 0 && $urandom_range(99) < beat_rate) shown_beat_a = 1;
    if (tag_queue_b.size() != 0 && $urandom_range(99) < tag_rate) shown_tag_b = 1;
    if (beat_queue_b.size() != 0 && $urandom_range(99) < beat_rate) shown_beat_b = 1;
    tag_valid_a  <= rst_n && shown_tag_a;
    tag_a        <= tag_queue_a.size() != 0 ? tag_queue_a[0] : '0;
    beat_valid_a <= rst_n && shown_beat_a;
    beat_a       <= beat_queue_a.size() != 0 ? beat_queue_a[0] : '0;
    tag_valid_b  <= rst_n && shown_tag_b;
    tag_b        <= tag_queue_b.size() != 0 ? tag_queue_b[0] : '0;
    beat_valid_b <= rst_n && shown_beat_b;
    beat_b       <= beat_queue_b.size() != 0 ? beat_queue_b[0] : '0;
    emit_allow_b <= rst_n && $urandom_range(99) < credit_rate;
    pop_enable   <= $urandom_range(99) < pop_rate;
  end

  assign stats_pop = stats_valid && pop_enable;

  // ==========================================================================
  // Checkers
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      // Slices of the two instances, in order
      if (slice_valid_a) slices_a.push_back(slice_a);
      if (slice_valid_b) slices_b.push_back(slice_b);
      while (slices_a.size() != 0 && slices_b.size() != 0) begin
        if (slices_b[0] !== slices_a[0])
          fail($sformatf(
               "B slice of row %0d slice %0d differs from A",
               slices_b[0].ctl.row,
               slices_b[0].ctl.slice
               ));
        void'(slices_a.pop_front());
        void'(slices_b.pop_front());
        slices_compared++;
      end

      // Parameter beats of B
      if (param_valid_b) begin
        if (param_tags.size() == 0) begin
          fail("unexpected parameter beat");
        end else begin
          if (param_word_b !== param_tags[0].beat || param_data_b !== param_beats[0].data ||
              param_err_b !== param_beats[0].err)
            fail($sformatf("parameter word %0d differs", param_tags[0].beat));
          void'(param_tags.pop_front());
          void'(param_beats.pop_front());
          params_checked++;
        end
      end

      // Ready pulses in row order
      if (ready_valid) begin
        if (ready_errs.size() == 0) fail("ready pulse without a row");
        else if (ready_err !== ready_errs.pop_front()) fail("ready_err differs");
      end

      // Row statistics at the FIFO head
      if (stats_valid && stats_pop) begin
        rows_popped++;
        if (expected.size() == 0) begin
          fail("statistics without an expected row");
        end else begin
          expect_t exp_row;
          exp_row = expected.pop_front();
          check_row(exp_row);
        end
      end
    end
  end

  task automatic check_row(expect_t exp_row);
    string where;
    where = $sformatf("row %0d", exp_row.row);
    rows_checked++;
    if (stats.err !== exp_row.err) begin
      fail($sformatf("%s: err %0b, expected %0b", where, stats.err, exp_row.err));
      return;
    end
    if (exp_row.err) return;
    if (stats.nan_row !== exp_row.nan_row) begin
      fail($sformatf("%s: nan_row %0b, expected %0b", where, stats.nan_row, exp_row.nan_row));
      return;
    end
    if (exp_row.nan_row) return;
    if (exp_row.opcode == VOP_SOFTMAX && stats.empty !== exp_row.empty) begin
      fail($sformatf("%s: empty %0b, expected %0b", where, stats.empty, exp_row.empty));
      return;
    end
    if (exp_row.opcode == VOP_SOFTMAX && exp_row.empty) return;
    if (exp_row.opcode != VOP_RMSNORM && 64'(stats.a) !== exp_row.a)
      fail($sformatf("%s: a %09h, expected %09h", where, stats.a, exp_row.a));
    if (64'(stats.b) !== exp_row.b)
      fail($sformatf("%s: b %09h, expected %09h", where, stats.b, exp_row.b));
    values_checked++;
  endtask

  // ==========================================================================
  // Row generation
  // ==========================================================================
  function automatic int unsigned in_bytes(logic [1:0] fmt);
    return fmt == VFMT_FP32 ? 4 : fmt == VFMT_BF16 ? 2 : 1;
  endfunction

  // A finite FP32 value with the biased exponent in [low, high]
  function automatic logic [31:0] fp32_value(int unsigned low, int unsigned high);
    return {1'($urandom), 8'($urandom_range(high, low)), 23'($urandom)};
  endfunction

  // Raw element j of a row in the command's input format
  function automatic logic [31:0] element_raw(command_t command, int unsigned j, logic [31:0] base);
    logic [1:0] fmt;
    logic [31:0] fp32;
    logic [7:0] e4m3;
    int unsigned pick;
    fmt  = command.desc.in_fmt;
    pick = $urandom_range(99);
    unique case (command.mix)
      MIX_PLAIN: fp32 = fp32_value(120, 132);
      MIX_WIDE:
      fp32 = pick < 10 ? {1'($urandom), 31'h0} :
          pick < 20 ? {1'($urandom), 8'h00, 23'($urandom)} : fp32_value(1, 254);
      MIX_SPECIAL:
      fp32 = pick < 8 ? 32'h7FC0_0000 | 32'($urandom_range(255)) << 16 :
          pick < 16 ? {1'($urandom), 31'h7F80_0000} : fp32_value(118, 134);
      MIX_RISING: fp32 = {1'b0, 8'(110 + ((j * 40) / 64) % 140), 23'($urandom)};
      MIX_CONSTANT: fp32 = base;
      MIX_HUGE: fp32 = {1'($urandom), 31'h7F40_0000};
      MIX_NEG_INF: fp32 = {!command.desc.scale[31], 31'h7F80_0000};
      MIX_EDGE_NAN: fp32 = (j == 0 && base[0]) ? 32'h7FC0_0000 : fp32_value(120, 130);
      default: fp32 = {base[31:23], 23'($urandom_range(255))};
    endcase
    if (fmt == VFMT_FP32) return fp32;
    if (fmt == VFMT_BF16) return {16'h0, fp32[31:16]};
    // E4M3 draws bytes directly, with the NaN code now and then
    unique case (command.mix)
      MIX_SPECIAL: e4m3 = pick < 8 ? 8'h7F | {1'($urandom), 7'h0} : 8'($urandom);
      MIX_CONSTANT: e4m3 = base[7:0];
      MIX_NEG_INF, MIX_HUGE: e4m3 = {1'($urandom), 7'h7E};
      MIX_RISING: e4m3 = {1'b0, 4'(1 + ((j * 14) / 64) % 14), 3'($urandom)};
      MIX_EDGE_NAN:
      e4m3 = (j == 0 && base[0]) ? 8'h7F : {1'($urandom), 4'($urandom_range(13, 4)), 3'($urandom)};
      default: begin
        e4m3 = 8'($urandom);
        if (e4m3[6:0] == 7'h7F) e4m3[0] = 1'b0;
      end
    endcase
    return {24'h0, e4m3};
  endfunction

  // Queues the tags and beats of one row and its expected statistics
  task automatic queue_row(command_t command, int unsigned r, ref int unsigned counts[3]);
    int unsigned         len;
    int unsigned         kept;
    int unsigned         bytes;
    int unsigned         per_beat;
    int unsigned         beats;
    logic         [31:0] base;
    logic         [31:0] raw            [];
    bit                  beat_err       [];
    cmx_vec_tag_t        tag;
    cmx_rd_rsp_t         rsp;
    expect_t             exp_row;
    int                  ref_err;
    int                  ref_nan;
    int                  ref_empty;
    longint              ref_a;
    longint              ref_b;
    int                  ref_nans;
    int                  ref_subnormals;
    int                  ref_zeroed;
    int                  limit;

    len      = command.desc.len;
    bytes    = in_bytes(command.desc.in_fmt);
    per_beat = 32 / bytes;
    kept     = len;
    if (command.desc.causal) begin
      limit = int'(r) + int'($signed(command.desc.mask_offset)) + 1;
      kept  = limit < 0 ? 0 : limit > int'(len) ? len : limit;
    end
    beats = (kept + per_beat - 1) / per_beat;

    // Values, with the row's edge NaN at the last element when drawn so
    base  = fp32_value(100, 150);
    raw   = new[beats * per_beat];
    for (int unsigned j = 0; j < beats * per_beat; j++) raw[j] = element_raw(command, j, base);
    if (command.mix == MIX_EDGE_NAN && !base[0] && kept != 0)
      raw[kept-1] = in_bytes(
          command.desc.in_fmt
      ) == 1 ? 32'hFF : 32'h7FC0_0001 >> (in_bytes(
          command.desc.in_fmt
      ) == 2 ? 16 : 0);
    beat_err = new[beats];
    foreach (beat_err[b]) beat_err[b] = $urandom_range(99) < command.err_percent;

    // Reference
    stats_ref_row_start();
    for (int unsigned j = 0; j < kept; j++) stats_ref_element(j, raw[j], beat_err[j/per_beat]);
    stats_ref_row_end(ref_err, ref_nan, ref_empty, ref_a, ref_b, ref_nans, ref_subnormals,
                      ref_zeroed);
    counts[0] += ref_nans;
    counts[1] += ref_subnormals;
    counts[2] |= ref_zeroed;
    exp_row = '{
        err: ref_err[0],
        nan_row: ref_nan[0],
        empty: ref_empty[0],
        a: ref_a,
        b: ref_b,
        opcode: command.desc.opcode,
        row: r
    };
    expected.push_back(exp_row);
    ready_errs.push_back(ref_err[0]);

    // Tags and beats
    tag          = '0;
    tag.row      = VecRowWidth'(r);
    tag.elems    = VecCountWidth'(kept);
    tag.cmd_last = r == command.desc.rows - 1;
    if (beats == 0) begin
      tag.first = 1'b1;
      tag.last  = 1'b1;
      tag_queue_a.push_back(tag);
      tag_queue_b.push_back(tag);
    end
    for (int unsigned b = 0; b < beats; b++) begin
      tag.read  = 1'b1;
      tag.beat  = VecBeatIdxWidth'(b);
      tag.first = b == 0;
      tag.last  = b == beats - 1;
      rsp.err   = beat_err[b];
      for (int unsigned e = 0; e < per_beat; e++) begin
        unique case (bytes)
          4: rsp.data[32*e+:32] = raw[b*per_beat+e];
          2: rsp.data[16*e+:16] = raw[b*per_beat+e][15:0];
          default: rsp.data[8*e+:8] = raw[b*per_beat+e][7:0];
        endcase
      end
      tag_queue_a.push_back(tag);
      tag_queue_b.push_back(tag);
      beat_queue_a.push_back(rsp);
      beat_queue_b.push_back(rsp);
    end
  endtask

  // Parameter beats ahead of the rows on the B stream
  task automatic queue_params(int unsigned words);
    cmx_vec_tag_t tag;
    cmx_rd_rsp_t  rsp;
    for (int unsigned w = 0; w < words; w++) begin
      tag       = '0;
      tag.read  = 1'b1;
      tag.param = 1'b1;
      tag.beat  = VecBeatIdxWidth'(w);
      rsp.err   = $urandom_range(9) == 0;
      for (int unsigned i = 0; i < 8; i++) rsp.data[32*i+:32] = $urandom;
      tag_queue_b.push_back(tag);
      beat_queue_b.push_back(rsp);
      param_tags.push_back(tag);
      param_beats.push_back(rsp);
    end
  endtask

  // ==========================================================================
  // Commands
  // ==========================================================================
  function automatic command_t make_command(logic [3:0] opcode, logic [1:0] fmt, int unsigned len,
                                            int unsigned rows, mix_e mix);
    command_t command;
    command.desc            = '0;
    command.desc.opcode     = opcode;
    command.desc.in_fmt     = fmt;
    command.desc.out_fmt    = VFMT_BF16;
    command.desc.len        = VecCountWidth'(len);
    command.desc.rows       = VecCountWidth'(rows);
    command.desc.nan_policy = 1'($urandom);
    command.desc.scale      = opcode == VOP_SOFTMAX ? Log2e : '0;
    command.desc.eps        = opcode == VOP_SOFTMAX ? '0 : Eps1e5;
    command.mix             = mix;
    command.err_percent     = 0;
    command.abort_row       = -1;
    return command;
  endfunction

  function automatic command_t random_command();
    command_t    command;
    logic [3:0]  opcode;
    logic [1:0]  fmt;
    int unsigned len;
    int unsigned pick;
    opcode = 4'($urandom_range(3, 1));
    fmt = 2'($urandom_range(2));
    pick = $urandom_range(99);
    len = pick < 30 ? $urandom_range(16, 1) :
        pick < 85 ? $urandom_range(300, 17) : $urandom_range(1500, 301);
    command = make_command(opcode, fmt, len, $urandom_range(90, 1), mix_e'($urandom_range(8)));
    if (opcode == VOP_SOFTMAX) begin
      pick = $urandom_range(9);
      command.desc.scale = pick < 4 ? {1'($urandom), Log2e[30:0]} :
          pick < 8 ? fp32_value(110, 140) : fp32_value(1, 254);
      if ($urandom_range(2) == 0) begin
        command.desc.causal      = 1'b1;
        command.desc.mask_offset = MaskOffsetWidth'($urandom_range(2 * len, 0) - int'(len));
      end
    end else begin
      pick = $urandom_range(9);
      command.desc.eps = pick < 3 ? 32'h0 : pick < 5 ? EpsSubnormal : pick < 8 ? Eps1e5 :
          fp32_value(100, 140) & 32'h7FFF_FFFF;
    end
    command.err_percent = $urandom_range(3) == 0 ? 3 : 0;
    command.abort_row   = $urandom_range(9) == 0 ? int'($urandom_range(command.desc.rows)) : -1;
    return command;
  endfunction

  // Runs one command to its last row, or to a flush at its abort row
  task automatic run_command(command_t command);
    int unsigned counts  [3];
    int unsigned started;
    counts = '{0, 0, 0};
    while (expected.size() != 0 || tag_queue_a.size() != 0 || tag_queue_b.size() != 0 ||
           slices_a.size() != 0 || slices_b.size() != 0 || param_tags.size() != 0)
      @(posedge clk);
    cmd <= command.desc;
    @(posedge clk);
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
    stats_ref_command(int'(command.desc.opcode), int'(command.desc.in_fmt),
                      int'(command.desc.nan_policy), int'(command.desc.scale),
                      int'(command.desc.eps), int'(command.desc.len));
    if (command.desc.opcode != VOP_SOFTMAX) queue_params($urandom_range(6, 1));
    repeat (20) @(posedge clk);

    // Rows, each started only with a free statistics slot
    rows_started = 0;
    rows_popped  = 0;
    started      = 0;
    for (int unsigned r = 0; r < command.desc.rows; r++) begin
      if (int'(r) == command.abort_row) break;
      while (rows_started - rows_popped >= Cfg.stats_slots) @(posedge clk);
      queue_row(command, r, counts);
      rows_started++;
      started++;
      if ($urandom_range(3) == 0) @(posedge clk);
    end

    if (command.abort_row >= 0) begin
      abort_command();
      return;
    end

    // Drain and compare the counts
    while (expected.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (nan_count != counts[0] || subnormal_count != counts[1] || nan_zeroed != counts[2][0])
      fail($sformatf(
           "counts %0d %0d %0b, expected %0d %0d %0b",
           nan_count,
           subnormal_count,
           nan_zeroed,
           counts[0],
           counts[1],
           counts[2][0]
           ));
  endtask

  // Stops issue, lets the reads in flight arrive, then flushes
  task automatic abort_command();
    while (tag_queue_a.size() != 0 || beat_queue_a.size() != 0) @(posedge clk);
    repeat ($urandom_range(60)) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    tag_queue_b.delete();
    beat_queue_b.delete();
    slices_a.delete();
    slices_b.delete();
    param_tags.delete();
    param_beats.delete();
    expected.delete();
    ready_errs.delete();
    repeat (3) @(posedge clk);
    for (int unsigned c = 0; c < 80; c++) begin
      if (stats_valid || sums_valid || ready_valid || slice_valid_a || slice_valid_b)
        fail("activity after flush");
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    command_t command;
    errors          = 0;
    rows_checked    = 0;
    values_checked  = 0;
    slices_compared = 0;
    params_checked  = 0;
    cycles          = 0;
    tag_rate        = 100;
    beat_rate       = 100;
    pop_rate        = 100;
    credit_rate     = 100;
    rst_n           = 1'b0;
    flush           = 1'b0;
    cmd_start       = 1'b0;
    cmd             = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed rows
    run_command(make_command(VOP_SOFTMAX, VFMT_BF16, 64, 70, MIX_RISING));
    run_command(make_command(VOP_SOFTMAX, VFMT_E4M3, 100, 40, MIX_RISING));
    run_command(make_command(VOP_SOFTMAX, VFMT_FP32, 37, 20, MIX_HUGE));
    command = make_command(VOP_SOFTMAX, VFMT_FP32, 37, 20, MIX_HUGE);
    command.desc.scale = {1'b1, Log2e[30:0]};
    run_command(command);
    run_command(make_command(VOP_SOFTMAX, VFMT_BF16, 40, 6, MIX_NEG_INF));
    command                  = make_command(VOP_SOFTMAX, VFMT_BF16, 50, 100, MIX_PLAIN);
    command.desc.causal      = 1'b1;
    command.desc.mask_offset = MaskOffsetWidth'(-20);
    run_command(command);
    run_command(make_command(VOP_SOFTMAX, VFMT_BF16, 12, 200, MIX_WIDE));
    for (int p = 0; p < 2; p++) begin
      command = make_command(VOP_SOFTMAX, VFMT_BF16, 33, 10, MIX_EDGE_NAN);
      command.desc.nan_policy = 1'(p);
      run_command(command);
      command = make_command(VOP_LAYERNORM, VFMT_FP32, 33, 10, MIX_EDGE_NAN);
      command.desc.nan_policy = 1'(p);
      run_command(command);
      command = make_command(VOP_RMSNORM, VFMT_E4M3, 70, 10, MIX_SPECIAL);
      command.desc.nan_policy = 1'(p);
      run_command(command);
    end
    run_command(make_command(VOP_LAYERNORM, VFMT_BF16, 256, 20, MIX_OFFSET));
    command = make_command(VOP_LAYERNORM, VFMT_BF16, 64, 8, MIX_CONSTANT);
    command.desc.eps = '0;
    run_command(command);
    command = make_command(VOP_RMSNORM, VFMT_FP32, 40, 8, MIX_HUGE);
    command.desc.eps = '0;
    run_command(command);
    run_command(make_command(VOP_RMSNORM, VFMT_BF16, 1, 80, MIX_WIDE));
    run_command(make_command(VOP_LAYERNORM, VFMT_E4M3, 2048, 3, MIX_WIDE));
    command = make_command(VOP_SOFTMAX, VFMT_BF16, 300, 30, MIX_SPECIAL);
    command.err_percent = 5;
    run_command(command);
    command = make_command(VOP_LAYERNORM, VFMT_BF16, 100, 80, MIX_PLAIN);
    command.abort_row = 50;
    run_command(command);

    // Random commands under random stalls
    for (int unsigned c = 0; c < RandomCommands; c++) begin
      tag_rate    = $urandom_range(100, 30);
      beat_rate   = $urandom_range(100, 30);
      pop_rate    = $urandom_range(100, 20);
      credit_rate = $urandom_range(100, 20);
      run_command(random_command());
    end

    repeat (300) @(posedge clk);
    if (slices_compared == 0 || values_checked < 1000 || params_checked == 0)
      fail($sformatf(
           "too few results: %0d slices, %0d values, %0d parameter beats",
           slices_compared,
           values_checked,
           params_checked
           ));
    if (errors == 0)
      $display(
          "PASS tb_cmx_vec_stats: %0d rows, %0d row values, %0d slices, %0d parameter beats",
          rows_checked,
          values_checked,
          slices_compared,
          params_checked
      );
    else $display("FAIL tb_cmx_vec_stats: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_cmx_vec_stats: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
