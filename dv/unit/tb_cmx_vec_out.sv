// ============================================================================
// tb_cmx_vec_out.sv : vector output path against the model arithmetic
// ============================================================================
module tb_cmx_vec_out;

  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  localparam int unsigned RandomCommands = 120;
  localparam int unsigned Phases = 3;
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned WordWidth = $clog2(CmxVecCfgDefault.param_channels / VecLanes);

  // Phase stimulus: slice and write-ready percentages
  localparam int unsigned SlicePercent[Phases] = '{100, 60, 100};
  localparam int unsigned ReadyPercent[Phases] = '{100, 80, 30};

  // Internal float arithmetic of the reference model
  import "DPI-C" function longint unsigned cmx_vf_add(
    input longint unsigned a,
    input longint unsigned b
  );
  import "DPI-C" function longint unsigned cmx_vf_mul(
    input longint unsigned a,
    input longint unsigned b
  );
  import "DPI-C" function longint unsigned cmx_vf_exp2(input longint unsigned d);
  import "DPI-C" function longint unsigned cmx_vf_decode(
    input int fmt,
    input int unsigned bits,
    output int subnormal
  );
  import "DPI-C" function int unsigned cmx_vf_encode(
    input int fmt,
    input longint unsigned v,
    output int saturated
  );

  logic                                  clk;
  logic                                  rst_n;
  logic                                  flush;
  cmx_vec_desc_t                         cmd;
  logic                                  cmd_start;
  logic                                  param_valid;
  logic            [VecBeatIdxWidth-1:0] param_word;
  logic            [       BeatBits-1:0] param_data;
  logic                                  param_err;
  logic                                  load_done;
  logic                                  load_err;
  logic                                  gamma_rd_en;
  logic            [      WordWidth-1:0] gamma_rd_word;
  logic            [       BeatBits-1:0] gamma_rd_data;
  logic                                  beta_rd_en;
  logic            [      WordWidth-1:0] beta_rd_word;
  logic            [       BeatBits-1:0] beta_rd_data;
  logic                                  slice_valid;
  cmx_vec_slice_t                        slice;
  logic                                  stats_valid;
  cmx_vec_stats_t                        stats;
  logic                                  stats_pop;
  logic                                  emit_allow;
  logic                                  oslice_valid;
  logic                                  oslice_ready;
  cmx_vec_oslice_t                       oslice;
  logic                                  wr_req_valid;
  logic                                  wr_req_ready;
  cmx_wr_req_t                           wr_req;
  logic                                  row_done_valid;
  cmx_vec_done_t                         row_done;
  logic            [               31:0] sat_count;
  logic                                  nan_out;
  logic                                  idle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Output path
  // ==========================================================================
  cmx_vec_params #(
      .Cfg(CmxVecCfgDefault)
  ) u_params (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cmd          (cmd),
      .cmd_start    (cmd_start),
      .param_valid  (param_valid),
      .param_word   (param_word),
      .param_data   (param_data),
      .param_err    (param_err),
      .load_done    (load_done),
      .load_err     (load_err),
      .gamma_rd_en  (gamma_rd_en),
      .gamma_rd_word(gamma_rd_word),
      .gamma_rd_data(gamma_rd_data),
      .beta_rd_en   (beta_rd_en),
      .beta_rd_word (beta_rd_word),
      .beta_rd_data (beta_rd_data)
  );

  cmx_vec_out #(
      .Cfg(CmxVecCfgDefault)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cmd          (cmd),
      .slice_valid  (slice_valid),
      .slice        (slice),
      .stats_valid  (stats_valid),
      .stats        (stats),
      .stats_pop    (stats_pop),
      .emit_allow   (emit_allow),
      .gamma_rd_en  (gamma_rd_en),
      .gamma_rd_word(gamma_rd_word),
      .gamma_rd_data(gamma_rd_data),
      .beta_rd_en   (beta_rd_en),
      .beta_rd_word (beta_rd_word),
      .beta_rd_data (beta_rd_data),
      .oslice_valid (oslice_valid),
      .oslice_ready (oslice_ready),
      .oslice       (oslice)
  );

  cmx_vec_writer #(
      .Cfg     (CmxVecCfgDefault),
      .wr_req_t(cmx_wr_req_t)
  ) u_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .halt          (1'b0),
      .cmd           (cmd),
      .cmd_start     (cmd_start),
      .oslice_valid  (oslice_valid),
      .oslice_ready  (oslice_ready),
      .oslice        (oslice),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (wr_req),
      .row_done_valid(row_done_valid),
      .row_done      (row_done),
      .sat_count     (sat_count),
      .nan_out       (nan_out),
      .idle          (idle)
  );

  // ==========================================================================
  // Values
  // ==========================================================================
  function automatic int unsigned format_bytes(input logic [1:0] fmt);
    return (fmt == VFMT_FP32) ? 4 : (fmt == VFMT_BF16) ? 2 : 1;
  endfunction

  function automatic cmx_vf_t negate(input cmx_vf_t value);
    return '{sign: !value.sign, exp: value.exp, man: value.man};
  endfunction

  // A finite value within 2^-range to 2^range, or a zero
  function automatic cmx_vf_t random_value(input int unsigned range);
    cmx_vf_t value;
    if ($urandom_range(19) == 0) return '{sign: 1'($urandom), exp: '0, man: '0};
    value.sign = 1'($urandom);
    value.exp  = VfExpWidth'(int'(VfBias) + $urandom_range(2 * range) - int'(range));
    value.man  = VfManWidth'($urandom);
    return value;
  endfunction

  function automatic logic [15:0] random_bf16();
    logic [15:0] code;
    code = 16'($urandom);
    if ($urandom_range(9) != 0) code[14:7] = 8'(127 + $urandom_range(8) - 4);
    if (code[14:7] == 8'hFF) code[14] = 1'b0;
    return code;
  endfunction

  function automatic cmx_vf_t decode_bf16(input logic [15:0] code);
    int subnormal;
    return cmx_vf_t'(cmx_vf_decode(int'(VFMT_BF16), 32'(code), subnormal));
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================
  cmx_vec_slice_t        slices           [$];
  cmx_vec_stats_t        stats_queue      [$];
  cmx_wr_req_t           expected_writes  [$];
  int unsigned           expected_rows;
  int unsigned           expected_sat;
  bit                    expected_nan;
  logic           [15:0] gamma            [$];
  logic           [15:0] beta             [$];
  int unsigned           errors;
  int unsigned           checked_writes;
  int unsigned           checked_rows;
  int unsigned           checked_elements;
  int unsigned           phase;
  int unsigned           loads_done;
  bit                    slices_open;
  bit                    slice_shown;

  task automatic report(string what);
    errors++;
    if (errors <= 20) $display("FAIL t=%0t: %s", $time, what);
  endtask

  // Result of one kept element, from the operation formulas
  function automatic cmx_vf_t element_result(input cmx_vec_desc_t desc, input cmx_vf_t x,
                                             input cmx_vf_t scale, input cmx_vec_stats_t row,
                                             input int unsigned j);
    longint unsigned value;
    unique case (desc.opcode)
      VOP_SOFTMAX: begin
        value = cmx_vf_mul(64'(x), 64'(scale));
        value = cmx_vf_add(value, 64'(negate(row.a)));
        value = cmx_vf_exp2(value);
        value = cmx_vf_mul(value, 64'(row.b));
      end
      VOP_LAYERNORM: begin
        value = cmx_vf_add(64'(x), 64'(negate(row.a)));
        value = cmx_vf_mul(value, 64'(row.b));
        value = cmx_vf_mul(value, 64'(decode_bf16(gamma[j])));
        value = cmx_vf_add(value, 64'(decode_bf16(beta[j])));
      end
      default: begin
        value = cmx_vf_mul(64'(x), 64'(row.b));
        value = cmx_vf_mul(value, 64'(decode_bf16(gamma[j])));
      end
    endcase
    return cmx_vf_t'(value);
  endfunction

  task automatic plan_row(input cmx_vec_desc_t desc, input cmx_vf_t scale, input int unsigned row);
    int unsigned           length;
    int unsigned           kept;
    int unsigned           in_bytes;
    int unsigned           out_bytes;
    int unsigned           slice_width;
    int unsigned           beat_elements;
    int unsigned           read_beats;
    int unsigned           slice_count;
    int unsigned           out_beats;
    int unsigned           pick;
    bit                    skip;
    bit                    softmax;
    cmx_vec_stats_t        row_stats;
    cmx_vec_slice_t        slice_in;
    cmx_vf_t               x             [$];
    logic           [ 1:0] cls           [$];
    logic           [31:0] code          [$];

    length            = int'(desc.len);
    in_bytes          = format_bytes(desc.in_fmt);
    out_bytes         = format_bytes(desc.out_fmt);
    slice_width       = (desc.in_fmt == VFMT_FP32) ? 8 : 16;
    beat_elements     = 32 / in_bytes;
    out_beats         = (length * out_bytes + 31) / 32;
    softmax           = (desc.opcode == VOP_SOFTMAX);
    pick              = $urandom_range(99);
    skip              = (pick < 5);
    kept              = (softmax && pick >= 5 && pick < 25) ? $urandom_range(length) : length;
    read_beats        = (kept * in_bytes + 31) / 32;
    slice_count       = read_beats * (beat_elements / slice_width);

    // Statistics of the row
    row_stats         = '0;
    row_stats.nan_row = ($urandom_range(29) == 0);
    row_stats.empty   = softmax && ($urandom_range(29) == 0);
    if (softmax) begin
      row_stats.a = '{
          sign: 1'($urandom_range(1)),
          exp: VfExpWidth'(VfBias + $urandom_range(4)),
          man: '0
      };
      row_stats.b = random_value(12);
      row_stats.b.sign = 1'b0;
    end else begin
      row_stats.a = random_value(8);
      row_stats.b = random_value(8);
      row_stats.b.sign = 1'b0;
    end
    stats_queue.push_back(row_stats);

    // Elements and their expected codes
    for (int j = 0; j < length; j++) begin
      cmx_vf_t        value;
      logic    [ 1:0] class_bits;
      logic    [31:0] result_code;
      int             saturated;
      value      = random_value(softmax ? 6 : 20);
      class_bits = VCLS_NUM;
      if (j >= kept) begin
        value      = VfZero;
        class_bits = VCLS_MASKED;
      end else if (softmax && $urandom_range(19) == 0) begin
        class_bits = VCLS_WZERO;
      end else if (softmax && $urandom_range(39) == 0) begin
        class_bits = VCLS_NAN;
        value      = VfNan;
      end
      saturated = 0;
      if (j >= kept) begin
        result_code = '0;
      end else if (row_stats.nan_row) begin
        result_code = cmx_vf_encode(int'(desc.out_fmt), 64'(VfNan), saturated);
      end else if (softmax && (row_stats.empty || class_bits != VCLS_NUM)) begin
        result_code = '0;
      end else begin
        result_code = cmx_vf_encode(
            int'(desc.out_fmt), 64'(element_result(desc, value, scale, row_stats, j)), saturated);
      end
      x.push_back(value);
      cls.push_back(class_bits);
      code.push_back(result_code);
      if (!skip && saturated != 0) expected_sat++;
      if (!skip && j < kept && row_stats.nan_row) expected_nan = 1'b1;
      if (!skip && j < kept && !row_stats.nan_row && !(softmax && (row_stats.empty ||
          class_bits != VCLS_NUM))) begin
        if (desc.out_fmt == VFMT_FP32 && result_code[30:23] == 8'hFF && result_code[22:0] != 0)
          expected_nan = 1'b1;
        if (desc.out_fmt == VFMT_BF16 && result_code[14:7] == 8'hFF && result_code[6:0] != 0)
          expected_nan = 1'b1;
        if (desc.out_fmt == VFMT_E4M3 && result_code[6:0] == 7'h7F) expected_nan = 1'b1;
      end
    end

    // Slices
    slice_in              = '0;
    slice_in.ctl.row      = VecRowWidth'(row);
    slice_in.ctl.elems    = VecCountWidth'(kept);
    slice_in.ctl.first    = 1'b1;
    slice_in.ctl.last     = 1'b1;
    slice_in.ctl.cmd_last = (row == int'(desc.rows) - 1);
    if (skip || kept == 0) begin
      slice_in.ctl.skip  = skip;
      slice_in.ctl.empty = !skip;
      for (int l = 0; l < VecLanes; l++) slice_in.cls[l] = VCLS_MASKED;
      slices.push_back(slice_in);
    end else begin
      for (int s = 0; s < slice_count; s++) begin
        slice_in.ctl.slice = VecSliceIdxWidth'(s);
        slice_in.ctl.first = (s == 0);
        slice_in.ctl.last  = (s == slice_count - 1);
        for (int l = 0; l < VecLanes; l++) begin
          int unsigned j;
          j = s * slice_width + l;
          slice_in.value[l] = VfZero;
          slice_in.cls[l] = VCLS_MASKED;
          if (l < slice_width && j < length) begin
            slice_in.value[l] = x[j];
            slice_in.cls[l]   = cls[j];
          end
        end
        slices.push_back(slice_in);
      end
    end

    // Writes
    expected_rows++;
    if (!skip) begin
      for (int b = 0; b < out_beats; b++) begin
        cmx_wr_req_t write;
        write      = '0;
        write.addr = 16'(int'(desc.y_base) + row * int'(desc.y_stride) + b);
        for (int p = 0; p < 32 / out_bytes; p++) begin
          int unsigned j;
          j = b * (32 / out_bytes) + p;
          if (j < length) begin
            for (int y = 0; y < out_bytes; y++) begin
              write.strb[p*out_bytes+y]        = 1'b1;
              write.data[8*(p*out_bytes+y)+:8] = code[j][8*y+:8];
            end
            checked_elements++;
          end
        end
        expected_writes.push_back(write);
      end
    end
  endtask

  // ==========================================================================
  // Drive and check
  // ==========================================================================
  // Inputs change on the falling edge and transfers are taken on the rising
  // edge. A slice is presented only with a credit, as unpack B does.
  assign stats_valid = (stats_queue.size() != 0);
  assign stats       = (stats_queue.size() != 0) ? stats_queue[0] : '0;

  always @(negedge clk) begin
    if (rst_n) begin
      slice_valid = slices_open && emit_allow && (slices.size() != 0) &&
          ($urandom_range(99) < SlicePercent[phase]);
      slice = (slices.size() != 0) ? slices[0] : '0;
      wr_req_ready = ($urandom_range(99) < ReadyPercent[phase]);
    end else begin
      slice_valid  = 1'b0;
      wr_req_ready = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (slice_valid) void'(slices.pop_front());
      if (stats_pop) begin
        if (stats_queue.size() == 0) report("statistics popped from an empty FIFO");
        else void'(stats_queue.pop_front());
      end

      if (wr_req_valid && wr_req_ready) begin
        if (expected_writes.size() == 0) begin
          report($sformatf("unexpected write at beat 0x%04x", wr_req.addr));
        end else begin
          cmx_wr_req_t want;
          logic [255:0] mask;
          want = expected_writes.pop_front();
          for (int y = 0; y < 32; y++) mask[8*y+:8] = {8{want.strb[y]}};
          if (wr_req.addr != want.addr || wr_req.strb != want.strb ||
              (wr_req.data & mask) != (want.data & mask))
            report($sformatf(
                   "write 0x%04x data %064x, want 0x%04x data %064x",
                   wr_req.addr,
                   wr_req.data & mask,
                   want.addr,
                   want.data & mask
                   ));
          checked_writes++;
        end
      end

      if (row_done_valid) checked_rows++;
      if (load_done) loads_done++;
    end
  end

  task automatic load_params(input cmx_vec_desc_t desc);
    int unsigned words;
    int unsigned loads_before;
    words        = (int'(desc.len) + 15) / 16;
    loads_before = loads_done;
    gamma.delete();
    beta.delete();
    for (int j = 0; j < 16 * words; j++) begin
      gamma.push_back(random_bf16());
      beta.push_back(random_bf16());
    end
    for (
        int phase_beta = 0; phase_beta < ((desc.opcode == VOP_LAYERNORM) ? 2 : 1); phase_beta++
    ) begin
      for (int w = 0; w < words; w++) begin
        @(negedge clk);
        param_valid = 1'b1;
        param_word  = VecBeatIdxWidth'(w + phase_beta * words);
        param_err   = 1'b0;
        for (int c = 0; c < 16; c++) begin
          param_data[16*c+:16] = phase_beta ? beta[16*w+c] : gamma[16*w+c];
        end
        if ($urandom_range(3) == 0) begin
          @(negedge clk);
          param_valid = 1'b0;
        end
      end
    end
    @(negedge clk);
    param_valid = 1'b0;
    @(negedge clk);
    if (loads_done != loads_before + 1 || load_err)
      report($sformatf("%0d load completions, load error %0b", loads_done - loads_before, load_err
             ));
  endtask

  task automatic run_command(input cmx_vec_desc_t desc, input string name);
    int unsigned cycles;
    int          subnormal;
    cmx_vf_t     scale;

    expected_rows = 0;
    expected_sat  = 0;
    expected_nan  = 1'b0;
    checked_rows  = 0;
    scale         = cmx_vf_t'(cmx_vf_decode(int'(VFMT_FP32), desc.scale, subnormal));

    @(negedge clk);
    cmd       = desc;
    cmd_start = 1'b1;
    @(negedge clk);
    cmd_start = 1'b0;
    if (desc.opcode != VOP_SOFTMAX) load_params(desc);
    for (int r = 0; r < int'(desc.rows); r++) plan_row(desc, scale, r);
    slices_open = 1'b1;

    cycles = 0;
    while ((checked_rows != expected_rows || expected_writes.size() != 0) &&
           cycles < TimeoutCycles) begin
      @(posedge clk);
      cycles++;
    end
    @(negedge clk);
    slices_open = 1'b0;
    if (cycles >= TimeoutCycles)
      report($sformatf(
             "%s: %0d of %0d rows done, %0d writes missing",
             name,
             checked_rows,
             expected_rows,
             expected_writes.size()
             ));
    if (stats_queue.size() != 0) report($sformatf("%s: statistics left in the FIFO", name));
    if (sat_count != expected_sat)
      report($sformatf("%s: saturation count %0d, want %0d", name, sat_count, expected_sat));
    if (nan_out != expected_nan)
      report($sformatf("%s: NAN_OUT %0b, want %0b", name, nan_out, expected_nan));
  endtask

  function automatic cmx_vec_desc_t random_command(input int unsigned index);
    cmx_vec_desc_t desc;
    int unsigned   out_beats;
    desc = '0;
    desc.opcode = (index % 3 == 0) ? VOP_SOFTMAX : (index % 3 == 1) ? VOP_LAYERNORM : VOP_RMSNORM;
    desc.in_fmt = 2'((index / 3) % 3);
    desc.out_fmt = 2'((index / 9) % 3);
    desc.len =
        VecCountWidth'(($urandom_range(3) == 0) ? $urandom_range(16, 1) : $urandom_range(400, 1));
    desc.rows = VecCountWidth'($urandom_range(6, 1));
    out_beats = (int'(desc.len) * format_bytes(desc.out_fmt) + 31) / 32;
    desc.y_base = 16'($urandom_range(20000));
    desc.y_stride = 16'(out_beats + $urandom_range(2));
    desc.scale = {1'($urandom_range(1)), 8'(127 + $urandom_range(6) - 3), 23'($urandom)};
    return desc;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    cmx_vec_desc_t desc;
    int unsigned   first_write;
    int unsigned   last_write;
    int unsigned   cycle;
    int unsigned   beats;

    errors           = 0;
    loads_done       = 0;
    checked_writes   = 0;
    checked_elements = 0;
    phase            = 0;
    flush            = 1'b0;
    cmd              = '0;
    cmd_start        = 1'b0;
    param_valid      = 1'b0;
    param_word       = '0;
    param_data       = '0;
    param_err        = 1'b0;
    slices_open      = 1'b0;
    slice_shown      = 1'b0;
    rst_n            = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Every operation and format pairing under stalls on both sides
    for (int c = 0; c < RandomCommands; c++) begin
      phase = c % Phases;
      desc  = random_command(c);
      run_command(desc, $sformatf("command %0d", c));
    end

    // Full rate through lanes, buffer and writer: LAYERNORM BF16, one beat
    // per cycle
    phase         = 0;
    desc          = '0;
    desc.opcode   = VOP_LAYERNORM;
    desc.in_fmt   = VFMT_BF16;
    desc.out_fmt  = VFMT_BF16;
    desc.len      = 512;
    desc.rows     = 16;
    desc.y_base   = 16'h2000;
    desc.y_stride = 16'd32;
    expected_rows = 0;
    expected_sat  = 0;
    expected_nan  = 1'b0;
    checked_rows  = 0;
    @(negedge clk);
    cmd       = desc;
    cmd_start = 1'b1;
    @(negedge clk);
    cmd_start = 1'b0;
    load_params(desc);
    for (int r = 0; r < int'(desc.rows); r++) plan_row(desc, VfOne, r);
    beats       = expected_writes.size();
    slices_open = 1'b1;
    cycle       = 0;
    first_write = 0;
    last_write  = 0;
    while (checked_rows != expected_rows && cycle < TimeoutCycles) begin
      @(posedge clk);
      cycle++;
      if (wr_req_valid && wr_req_ready) begin
        if (first_write == 0) first_write = cycle;
        last_write = cycle;
      end
    end
    slices_open = 1'b0;
    $display("full rate: %0d beats in %0d cycles", beats, last_write - first_write + 1);
    if (last_write - first_write + 1 > beats + beats / 50)
      report($sformatf("full rate: %0d beats took %0d cycles", beats, last_write - first_write + 1
             ));

    // Summary
    $display("%0d writes and %0d elements checked", checked_writes, checked_elements);
    if (checked_writes < 1000) begin
      errors++;
      $display("FAIL too few writes were checked");
    end
    if (errors == 0) $display("PASS tb_cmx_vec_out");
    else $display("FAIL tb_cmx_vec_out: %0d errors", errors);
    $finish;
  end

endmodule
