// ============================================================================
// tb_cmx_vec_writer.sv : vector writer against a reference packer
// ============================================================================
module tb_cmx_vec_writer;

  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  localparam int unsigned RandomCommands = 400;
  localparam int unsigned Phases = 4;
  localparam int unsigned TimeoutCycles = 200000;

  // Phase stimulus: slice and write-ready percentages
  localparam int unsigned SlicePercent[Phases] = '{100, 70, 100, 40};
  localparam int unsigned ReadyPercent[Phases] = '{100, 60, 20, 90};

  // Row kinds
  typedef enum int {
    ROW_FULL,
    ROW_CAUSAL,
    ROW_EMPTY,
    ROW_SKIP,
    ROW_ERROR,
    ROW_WEIGHTLESS
  } row_kind_e;

  logic                   clk;
  logic                   rst_n;
  logic                   flush;
  logic                   halt;
  cmx_vec_desc_t          cmd;
  logic                   cmd_start;
  logic                   oslice_valid;
  logic                   oslice_ready;
  cmx_vec_oslice_t        oslice;
  logic                   wr_req_valid;
  logic                   wr_req_ready;
  cmx_wr_req_t            wr_req;
  logic                   row_done_valid;
  cmx_vec_done_t          row_done;
  logic            [31:0] sat_count;
  logic                   nan_out;
  logic                   idle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  cmx_vec_writer #(
      .Cfg     (CmxVecCfgDefault),
      .wr_req_t(cmx_wr_req_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .halt          (halt),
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
  // Formats
  // ==========================================================================
  function automatic int unsigned format_bytes(input logic [1:0] fmt);
    return (fmt == VFMT_FP32) ? 4 : (fmt == VFMT_BF16) ? 2 : 1;
  endfunction

  function automatic logic [31:0] quiet_nan(input logic [1:0] fmt);
    return (fmt == VFMT_FP32) ? 32'h7FC0_0000 : (fmt == VFMT_BF16) ? 32'h7FC0 : 32'h7F;
  endfunction

  function automatic logic [31:0] largest(input logic [1:0] fmt, input logic sign);
    unique case (fmt)
      VFMT_FP32: return {sign, 31'h7F7F_FFFF};
      VFMT_BF16: return {16'h0, sign, 15'h7F7F};
      default:   return {24'h0, sign, 7'h7E};
    endcase
  endfunction

  // A random finite code of the format, zeros and subnormals included
  function automatic logic [31:0] random_code(input logic [1:0] fmt);
    logic [31:0] code;
    unique case (fmt)
      VFMT_FP32: begin
        code = $urandom;
        if (code[30:23] == 8'hFF) code[30] = 1'b0;
      end
      VFMT_BF16: begin
        code = 32'($urandom_range(16'hFFFF));
        if (code[14:7] == 8'hFF) code[14] = 1'b0;
      end
      default: begin
        code = 32'($urandom_range(8'hFF));
        if (code[6:0] == 7'h7F) code[0] = 1'b0;
      end
    endcase
    if ($urandom_range(15) == 0)
      code = code & ((fmt == VFMT_FP32) ? 32'h807F_FFFF : (fmt == VFMT_BF16) ? 32'h807F : 32'h87);
    return code;
  endfunction

  // Exact internal float of a finite code
  function automatic cmx_vf_t from_code(input logic [1:0] fmt, input logic [31:0] code);
    cmx_vf_t        value;
    int             exponent;
    int             bias;
    int             man_bits;
    logic    [31:0] man;
    int             top;
    unique case (fmt)
      VFMT_FP32: begin
        value.sign = code[31];
        exponent   = int'(code[30:23]);
        man        = 32'(code[22:0]);
        man_bits   = 23;
        bias       = 127;
      end
      VFMT_BF16: begin
        value.sign = code[15];
        exponent   = int'(code[14:7]);
        man        = 32'(code[6:0]);
        man_bits   = 7;
        bias       = 127;
      end
      default: begin
        value.sign = code[7];
        exponent   = int'(code[6:3]);
        man        = 32'(code[2:0]);
        man_bits   = 3;
        bias       = 7;
      end
    endcase
    if (exponent == 0 && man == 0) begin
      value.exp = '0;
      value.man = '0;
    end else if (exponent == 0) begin
      top = 0;
      for (int b = 0; b < man_bits; b++) if (man[b]) top = b;
      value.exp = VfExpWidth'(VfBias + 1 - bias - man_bits + top);
      value.man = VfManWidth'((man - (32'd1 << top)) << (VfManWidth - top));
    end else begin
      value.exp = VfExpWidth'(VfBias + exponent - bias);
      value.man = VfManWidth'(man << (VfManWidth - man_bits));
    end
    return value;
  endfunction

  function automatic cmx_vf_t random_internal();
    cmx_vf_t value;
    value.sign = 1'($urandom);
    value.exp  = VfExpWidth'($urandom);
    value.man  = VfManWidth'($urandom);
    return value;
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Each element of a command carries the value given to the writer and the
  // code expected in Y, with its saturation and NaN flags.
  typedef struct {
    cmx_vf_t     value;
    logic [31:0] code;
    bit          sat;
    bit          nan;
  } element_t;

  cmx_vec_oslice_t        slices         [               $];
  cmx_wr_req_t            expected_writes[               $];
  logic            [31:0] expected_strb  [               $];
  cmx_vec_done_t          expected_done  [               $];
  int unsigned            writes_at_done [               $];
  int unsigned            expected_sat;
  bit                     expected_nan;
  int unsigned            planned_writes;
  int unsigned            accepted;
  int unsigned            errors;
  int unsigned            checked_rows;
  int unsigned            checked_writes;
  int unsigned            dropped_beats;
  int unsigned            zero_beats;
  int unsigned            phase;
  int unsigned            kind_count     [ROW_WEIGHTLESS+1];

  task automatic report(string what);
    errors++;
    if (errors <= 20) $display("FAIL t=%0t: %s", $time, what);
  endtask

  function automatic element_t make_element(input logic [1:0] out_fmt, input bit weightless);
    element_t    element;
    int unsigned pick;
    pick = $urandom_range(99);
    element.sat = 1'b0;
    element.nan = 1'b0;
    if (weightless) pick = 99;
    if (pick < 4) begin
      element.value = VfNan;
      element.code  = quiet_nan(out_fmt);
      element.nan   = 1'b1;
    end else if (pick < 8) begin
      element.value     = random_internal();
      element.value.exp = (pick < 6) ? '1 : VfExpWidth'(VfBias + 200);
      element.value.man = (pick < 6) ? '0 : element.value.man;
      element.code      = largest(out_fmt, element.value.sign);
      element.sat       = 1'b1;
    end else if (pick < 95) begin
      element.code  = random_code(out_fmt);
      element.value = from_code(out_fmt, element.code);
    end else begin
      element.value = VfZero;
      element.code  = '0;
    end
    return element;
  endfunction

  // One row: its slices in issue order, its expected writes and completion
  task automatic plan_row(input cmx_vec_desc_t desc, input int unsigned row, input row_kind_e kind);
    int unsigned            in_bytes;
    int unsigned            out_bytes;
    int unsigned            length;
    int unsigned            kept;
    int unsigned            slice_width;
    int unsigned            beat_elements;
    int unsigned            out_elements;
    int unsigned            read_beats;
    int unsigned            slice_count;
    int unsigned            out_beats;
    bit                     weightless;
    bit                     suppressed;
    bit                     err_beat      [$];
    element_t               elements      [$];
    cmx_vec_oslice_t        slice;
    cmx_vec_done_t          done;
    logic            [15:0] row_addr;

    in_bytes      = format_bytes(desc.in_fmt);
    out_bytes     = format_bytes(desc.out_fmt);
    length        = int'(desc.len);
    slice_width   = (desc.in_fmt == VFMT_FP32) ? 8 : 16;
    beat_elements = 32 / in_bytes;
    out_elements  = 32 / out_bytes;
    out_beats     = (length * out_bytes + 31) / 32;
    row_addr      = 16'(int'(desc.y_base) + row * int'(desc.y_stride));
    weightless    = (kind == ROW_WEIGHTLESS);
    kind_count[kind]++;

    unique case (kind)
      ROW_CAUSAL: kept = $urandom_range(length, 1);
      ROW_EMPTY, ROW_SKIP: kept = 0;
      ROW_ERROR: kept = ($urandom_range(1)) ? length : $urandom_range(length, 1);
      default: kept = length;
    endcase
    read_beats  = (kept * in_bytes + 31) / 32;
    slice_count = read_beats * (beat_elements / slice_width);

    for (int b = 0; b < read_beats; b++)
      err_beat.push_back(kind == ROW_ERROR && $urandom_range(2) == 0);
    if (kind == ROW_ERROR) err_beat[$urandom_range(read_beats-1)] = 1'b1;
    for (int j = 0; j < length; j++) elements.push_back(make_element(desc.out_fmt, weightless));

    // Slices
    slice              = '0;
    slice.ctl.row      = VecRowWidth'(row);
    slice.ctl.elems    = VecCountWidth'(kept);
    slice.ctl.first    = 1'b1;
    slice.ctl.last     = 1'b1;
    slice.ctl.cmd_last = (row == int'(desc.rows) - 1);
    slice.empty_row    = weightless || kind == ROW_EMPTY;
    if (kind == ROW_SKIP || kind == ROW_EMPTY) begin
      slice.ctl.skip  = (kind == ROW_SKIP);
      slice.ctl.empty = (kind == ROW_EMPTY);
      slices.push_back(slice);
    end else begin
      for (int s = 0; s < slice_count; s++) begin
        slice.ctl.slice = VecSliceIdxWidth'(s);
        slice.ctl.first = (s == 0);
        slice.ctl.last  = (s == slice_count - 1);
        slice.ctl.err   = err_beat[s*slice_width/beat_elements];
        slice.valid     = '0;
        for (int l = 0; l < VecLanes; l++) begin
          int unsigned j;
          j = s * slice_width + l;
          slice.value[l] = VfZero;
          if (l < slice_width && j < kept) begin
            slice.valid[l] = 1'b1;
            slice.value[l] = slice.ctl.err ? random_internal() : elements[j].value;
          end
        end
        slices.push_back(slice);
      end
    end

    // Writes
    suppressed = (kind == ROW_SKIP);
    if (kind != ROW_SKIP) begin
      for (int b = 0; b < out_beats; b++) begin
        cmx_wr_req_t        write;
        logic        [31:0] strb;
        bit                 drop;
        bit                 any_kept;
        int unsigned        beat_sat;
        bit                 beat_nan;
        write      = '0;
        strb       = '0;
        drop       = 1'b0;
        any_kept   = 1'b0;
        beat_sat   = 0;
        beat_nan   = 1'b0;
        write.addr = row_addr + 16'(b);
        for (int p = 0; p < out_elements; p++) begin
          int unsigned j;
          j = b * out_elements + p;
          if (j < length) begin
            for (int y = 0; y < out_bytes; y++) strb[p*out_bytes+y] = 1'b1;
            if (j < read_beats * beat_elements && err_beat[j/beat_elements]) drop = 1'b1;
            if (j < kept) begin
              any_kept = 1'b1;
              for (int y = 0; y < out_bytes; y++)
              write.data[8*(p*out_bytes+y)+:8] = elements[j].code[8*y+:8];
              if (elements[j].sat) beat_sat++;
              if (elements[j].nan) beat_nan = 1'b1;
            end
          end
        end
        write.strb = strb;
        if (drop) begin
          suppressed = 1'b1;
          dropped_beats++;
        end else begin
          expected_writes.push_back(write);
          expected_strb.push_back(strb);
          planned_writes++;
          expected_sat += beat_sat;
          if (beat_nan) expected_nan = 1'b1;
          if (!any_kept) zero_beats++;
        end
      end
    end

    done.suppressed = suppressed;
    done.empty      = (weightless || kind == ROW_EMPTY) && !suppressed;
    done.cmd_last   = (row == int'(desc.rows) - 1);
    expected_done.push_back(done);
    writes_at_done.push_back(planned_writes);
  endtask

  function automatic cmx_vec_desc_t random_command();
    cmx_vec_desc_t desc;
    int unsigned out_beats;
    int unsigned pick;
    int unsigned lengths[20] = '{
        1,
        2,
        7,
        8,
        9,
        15,
        16,
        17,
        24,
        31,
        32,
        33,
        48,
        63,
        64,
        65,
        100,
        255,
        256,
        257
    };
    desc          = '0;
    desc.opcode   = VOP_SOFTMAX;
    desc.in_fmt   = 2'($urandom_range(2));
    desc.out_fmt  = 2'($urandom_range(2));
    pick          = $urandom_range(29);
    desc.len      = VecCountWidth'((pick < 20) ? lengths[pick] : $urandom_range(700, 1));
    desc.rows     = VecCountWidth'($urandom_range(8, 1));
    out_beats     = (int'(desc.len) * format_bytes(desc.out_fmt) + 31) / 32;
    desc.y_base   = 16'($urandom_range(30000));
    desc.y_stride = 16'(out_beats + $urandom_range(3));
    return desc;
  endfunction

  task automatic plan_command(input cmx_vec_desc_t desc, input bit mixed);
    expected_sat = 0;
    expected_nan = 1'b0;
    for (int r = 0; r < int'(desc.rows); r++) begin
      row_kind_e   kind;
      int unsigned pick;
      pick = $urandom_range(99);
      if (!mixed) kind = ROW_FULL;
      else if (pick < 40) kind = ROW_FULL;
      else if (pick < 55) kind = ROW_CAUSAL;
      else if (pick < 65) kind = ROW_EMPTY;
      else if (pick < 75) kind = ROW_SKIP;
      else if (pick < 92) kind = ROW_ERROR;
      else kind = ROW_WEIGHTLESS;
      plan_row(desc, r, kind);
    end
  endtask

  // ==========================================================================
  // Drive and check
  // ==========================================================================
  // Inputs change on the falling edge and transfers are taken on the rising
  // edge, where the design's outputs still hold their values from before it.
  bit slice_shown;
  bit slices_open;

  always @(negedge clk) begin
    if (rst_n) begin
      if (!(oslice_valid && slice_shown)) begin
        oslice_valid = slices_open && (slices.size() != 0) &&
            ($urandom_range(99) < SlicePercent[phase]);
        if (oslice_valid) oslice = slices[0];
      end
      slice_shown  = oslice_valid;
      wr_req_ready = ($urandom_range(99) < ReadyPercent[phase]);
    end else begin
      oslice_valid = 1'b0;
      slice_shown  = 1'b0;
      wr_req_ready = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (oslice_valid && oslice_ready) begin
        void'(slices.pop_front());
        slice_shown = 1'b0;
      end

      if (wr_req_valid && wr_req_ready) begin
        if (expected_writes.size() == 0) begin
          report($sformatf("unexpected write at beat 0x%04x", wr_req.addr));
        end else begin
          cmx_wr_req_t want;
          logic [31:0] strb;
          logic [255:0] mask;
          want = expected_writes.pop_front();
          strb = expected_strb.pop_front();
          for (int y = 0; y < 32; y++) mask[8*y+:8] = {8{strb[y]}};
          if (wr_req.addr != want.addr || wr_req.strb != want.strb ||
              (wr_req.data & mask) != (want.data & mask))
            report($sformatf(
                   "write 0x%04x strb %08x data %064x, want 0x%04x strb %08x data %064x",
                   wr_req.addr,
                   wr_req.strb,
                   wr_req.data & mask,
                   want.addr,
                   want.strb,
                   want.data & mask
                   ));
          accepted++;
          checked_writes++;
        end
      end

      if (row_done_valid) begin
        if (expected_done.size() == 0) begin
          report("unexpected row completion");
        end else begin
          cmx_vec_done_t want;
          int unsigned   writes;
          want   = expected_done.pop_front();
          writes = writes_at_done.pop_front();
          if (row_done != want) report($sformatf("row completion %b, want %b", row_done, want));
          if (accepted != writes)
            report($sformatf("row completed after %0d writes, want %0d", accepted, writes));
          checked_rows++;
        end
      end
    end
  end

  task automatic start_command(input cmx_vec_desc_t desc);
    @(negedge clk);
    cmd       = desc;
    cmd_start = 1'b1;
    @(negedge clk);
    cmd_start   = 1'b0;
    slices_open = 1'b1;
  endtask

  task automatic wait_rows(input string name);
    int unsigned cycles;
    cycles = 0;
    while ((expected_done.size() != 0 || expected_writes.size() != 0) &&
           cycles < TimeoutCycles) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= TimeoutCycles)
      report($sformatf(
             "%s: %0d rows and %0d writes still missing",
             name,
             expected_done.size(),
             expected_writes.size()
             ));
    @(negedge clk);
    if (sat_count != expected_sat)
      report($sformatf("%s: saturation count %0d, want %0d", name, sat_count, expected_sat));
    if (nan_out != expected_nan)
      report($sformatf("%s: NAN_OUT %0b, want %0b", name, nan_out, expected_nan));
    if (!idle) report($sformatf("%s: writer not idle after the last row", name));
  endtask

  task automatic clear_reference();
    slices.delete();
    expected_writes.delete();
    expected_strb.delete();
    expected_done.delete();
    writes_at_done.delete();
    accepted       = 0;
    planned_writes = 0;
    slices_open    = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    cmx_vec_desc_t desc;
    int unsigned   first_write;
    int unsigned   last_write;
    int unsigned   cycle;
    int unsigned   beats;

    errors         = 0;
    checked_rows   = 0;
    checked_writes = 0;
    dropped_beats  = 0;
    zero_beats     = 0;
    phase          = 0;
    flush          = 1'b0;
    halt           = 1'b0;
    cmd            = '0;
    cmd_start      = 1'b0;
    oslice         = '0;
    slice_shown    = 1'b0;
    foreach (kind_count[k]) kind_count[k] = 0;
    clear_reference();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Full rate: one write a cycle for every layout that fills a beat per
    // slice or per half slice
    for (int f = 0; f < 4; f++) begin
      desc = '0;
      desc.opcode = VOP_SOFTMAX;
      desc.in_fmt = (f == 3) ? VFMT_FP32 : VFMT_BF16;
      desc.out_fmt = (f == 0) ? VFMT_BF16 : (f == 1) ? VFMT_FP32 : (f == 2) ? VFMT_E4M3 : VFMT_FP32;
      desc.len = 256;
      desc.rows = 32;
      desc.y_base = 16'h1000;
      desc.y_stride = 16'((256 * format_bytes(desc.out_fmt)) / 32);
      phase = 0;
      clear_reference();
      plan_command(desc, 1'b0);
      beats = expected_writes.size();
      start_command(desc);
      cycle       = 0;
      first_write = 0;
      last_write  = 0;
      while (expected_done.size() != 0 && cycle < TimeoutCycles) begin
        @(posedge clk);
        cycle++;
        if (wr_req_valid && wr_req_ready) begin
          if (first_write == 0) first_write = cycle;
          last_write = cycle;
        end
      end
      wait_rows("full rate");
      $display("layout %0d: %0d beats in %0d cycles", f, beats, last_write - first_write + 1);
      if (f != 2 && last_write - first_write + 1 > beats + beats / 50)
        report($sformatf(
               "layout %0d: %0d beats took %0d cycles", f, beats, last_write - first_write + 1));
      if (f == 2 && last_write - first_write + 1 > 2 * beats + beats / 25)
        report($sformatf(
               "layout %0d: %0d beats took %0d cycles", f, beats, last_write - first_write + 1));
    end

    // Random commands under slice gaps and write backpressure
    for (int c = 0; c < RandomCommands; c++) begin
      phase = c % Phases;
      clear_reference();
      desc = random_command();
      plan_command(desc, 1'b1);
      start_command(desc);
      wait_rows($sformatf("command %0d", c));

      // Abort: halt in mid-command, then flush
      if (c % 50 == 17) begin
        clear_reference();
        desc = random_command();
        desc.len = 300;
        desc.y_stride = 16'(300);
        plan_command(desc, 1'b1);
        start_command(desc);
        repeat ($urandom_range(60, 5)) @(posedge clk);
        @(negedge clk);
        halt = 1'b1;
        repeat (40) @(posedge clk);
        @(negedge clk);
        if (wr_req_valid) report("write still presented 40 cycles into a halt");
        flush = 1'b1;
        clear_reference();
        oslice_valid = 1'b0;
        slice_shown  = 1'b0;
        @(negedge clk);
        flush = 1'b0;
        halt  = 1'b0;
      end

      // Reset in mid-command, then a command from the first cycle after it
      if (c % 50 == 33) begin
        clear_reference();
        desc = random_command();
        plan_command(desc, 1'b1);
        start_command(desc);
        repeat ($urandom_range(40, 2)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        clear_reference();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        desc  = random_command();
        plan_command(desc, 1'b1);
        cmd       = desc;
        cmd_start = 1'b1;
        @(negedge clk);
        cmd_start   = 1'b0;
        slices_open = 1'b1;
        wait_rows("after reset");
      end
    end

    // Summary
    $display("%0d rows, %0d writes checked, %0d beats dropped, %0d zero beats", checked_rows,
             checked_writes, dropped_beats, zero_beats);
    $display("rows: %0d full, %0d causal, %0d empty, %0d skipped, %0d with errors, %0d weightless",
             kind_count[ROW_FULL], kind_count[ROW_CAUSAL], kind_count[ROW_EMPTY],
             kind_count[ROW_SKIP], kind_count[ROW_ERROR], kind_count[ROW_WEIGHTLESS]);
    if (checked_rows < 1000 || dropped_beats == 0 || zero_beats == 0) begin
      errors++;
      $display("FAIL too few rows, dropped beats or zero beats were checked");
    end
    if (errors == 0) $display("PASS tb_cmx_vec_writer");
    else $display("FAIL tb_cmx_vec_writer: %0d errors", errors);
    $finish;
  end

endmodule
