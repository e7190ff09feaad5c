// ============================================================================
// tb_vec_coverage.sv : vector unit functional cover points
// ============================================================================
module tb_vec_coverage
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg = CmxVecCfgDefault
) (
          tb_cmx_if                                         ifc,
    input cmx_axil_req_t                                    axil_req,
    input logic                                             rd_a_rsp_valid,
    input cmx_rd_rsp_t                                      rd_a_rsp,
    input logic                                             rd_b_rsp_valid,
    input cmx_rd_rsp_t                                      rd_b_rsp,
    // Occupancy nets of cmx_vec_top, connected by hierarchical name
    input logic          [   $clog2(Cfg.stats_slots+1)-1:0] stats_fifo_count,
    input logic          [     $clog2(Cfg.out_depth+1)-1:0] out_buffer_count,
    input logic          [$clog2(Cfg.rd_outstanding+1)-1:0] credits_held_a,
    input logic          [$clog2(Cfg.rd_outstanding+1)-1:0] credits_held_b
);

  localparam int unsigned Slots = 64;
  localparam int unsigned BeatBytes = 32;
  localparam longint DropRowKey = 65536;

  localparam logic [1:0] PosFirst = 2'd0;
  localparam logic [1:0] PosMiddle = 2'd1;
  localparam logic [1:0] PosLast = 2'd2;

  localparam logic [2:0] KindDescriptor = 3'd0;
  localparam logic [2:0] KindStats = 3'd1;
  localparam logic [2:0] KindOutput = 3'd2;
  localparam logic [2:0] KindParam = 3'd3;
  localparam logic [2:0] KindUnknown = 3'd4;

  localparam logic [2:0] ClassNan = 3'd0;
  localparam logic [2:0] ClassPosInf = 3'd1;
  localparam logic [2:0] ClassNegInf = 3'd2;
  localparam logic [2:0] ClassSubnormal = 3'd3;
  localparam logic [2:0] ClassZero = 3'd4;
  localparam logic [2:0] ClassFinite = 3'd5;

  localparam logic [2:0] PhaseIdle = 3'd0;
  localparam logic [2:0] PhaseParam = 3'd1;
  localparam logic [2:0] PhaseStats = 3'd2;
  localparam logic [2:0] PhaseOutput = 3'd3;
  localparam logic [2:0] PhaseLastWrites = 3'd4;
  localparam logic [2:0] PhaseOther = 3'd5;

  localparam logic [2:0] LenOne = 3'd0;
  localparam logic [2:0] LenShort = 3'd1;
  localparam logic [2:0] LenWhole = 3'd2;
  localparam logic [2:0] LenPartial = 3'd3;
  localparam logic [2:0] LenMax = 3'd4;

  localparam logic [1:0] RowMasked = 2'd0;
  localparam logic [1:0] RowPartial = 2'd1;
  localparam logic [1:0] RowKept = 2'd2;

  logic clk;
  assign clk = ifc.clk;

  // ==========================================================================
  // Sampled values
  // ==========================================================================
  logic [3:0] opcode;
  logic [1:0] in_fmt;
  logic [1:0] out_fmt;
  logic       nan_policy;
  logic [2:0] elem_class;
  logic [2:0] error_kind;
  logic [1:0] error_position;
  logic [2:0] abort_phase;
  logic [2:0] len_class;
  logic [1:0] row_mask;
  logic       in_place_narrow;
  logic [1:0] full_kind;

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  // retired commands, OK or READ_ERROR
  covergroup cg_format;
    cp_opcode: coverpoint opcode {
      bins softmax = {VOP_SOFTMAX}; bins layernorm = {VOP_LAYERNORM}; bins rmsnorm = {VOP_RMSNORM};
    }
    cp_in: coverpoint in_fmt {
      bins fp32 = {VFMT_FP32}; bins bf16 = {VFMT_BF16}; bins e4m3 = {VFMT_E4M3};
    }
    cp_out: coverpoint out_fmt {
      bins fp32 = {VFMT_FP32}; bins bf16 = {VFMT_BF16}; bins e4m3 = {VFMT_E4M3};
    }
    cp_policy: coverpoint nan_policy {bins propagate = {1'b0}; bins zero = {1'b1};}
    opcode_in_out_policy: cross cp_opcode, cp_in, cp_out, cp_policy;
  endgroup

  // kept elements of statistics beats read without error
  covergroup cg_class;
    cp_opcode: coverpoint opcode {
      bins softmax = {VOP_SOFTMAX}; bins layernorm = {VOP_LAYERNORM}; bins rmsnorm = {VOP_RMSNORM};
    }
    cp_class: coverpoint elem_class {
      bins nan = {ClassNan};
      bins pos_inf = {ClassPosInf};
      bins neg_inf = {ClassNegInf};
      bins subnormal = {ClassSubnormal};
      bins zero = {ClassZero};
    }
    opcode_class: cross cp_opcode, cp_class;
  endgroup

  // read responses with err set
  covergroup cg_read_error;
    cp_kind: coverpoint error_kind {
      bins descriptor = {KindDescriptor};
      bins stats = {KindStats};
      bins output_pass = {KindOutput};
      bins param = {KindParam};
    }
    cp_position: coverpoint error_position {
      bins first = {PosFirst}; bins middle = {PosMiddle}; bins last = {PosLast};
    }
    kind_position: cross cp_kind, cp_position;
  endgroup

  // CTRL writes with ABORT set
  covergroup cg_abort;
    cp_phase: coverpoint abort_phase {
      bins idle = {PhaseIdle};
      bins param_load = {PhaseParam};
      bins stats_pass = {PhaseStats};
      bins output_pass = {PhaseOutput};
      bins last_writes = {PhaseLastWrites};
    }
  endgroup

  // retired commands
  covergroup cg_length;
    cp_len: coverpoint len_class {
      bins one = {LenOne};
      bins below_beat = {LenShort};
      bins whole_beats = {LenWhole};
      bins partial_beat = {LenPartial};
      bins max = {LenMax};
    }
  endgroup

  covergroup cg_causal;
    cp_row: coverpoint row_mask {
      bins fully_masked = {RowMasked}; bins partly_masked = {RowPartial}; bins unmasked = {RowKept};
    }
  endgroup

  covergroup cg_in_place;
    cp_width: coverpoint in_place_narrow {bins equal = {1'b0}; bins narrower = {1'b1};}
  endgroup

  // every cycle in which one of the states holds
  covergroup cg_full;
    cp_state: coverpoint full_kind {
      bins stats_fifo_full = {2'd0};
      bins out_buffer_full_stalled = {2'd1};
      bins credits_a_exhausted = {2'd2};
      bins credits_b_exhausted = {2'd3};
    }
  endgroup

  cg_format     format_cg = new;
  cg_class      class_cg = new;
  cg_read_error read_error_cg = new;
  cg_abort      abort_cg = new;
  cg_length     length_cg = new;
  cg_causal     causal_cg = new;
  cg_in_place   in_place_cg = new;
  cg_full       full_cg = new;

  // ==========================================================================
  // Layout helpers
  // ==========================================================================
  function automatic int unsigned bytes_of(input logic [1:0] fmt);
    case (fmt)
      VFMT_FP32: return 4;
      VFMT_BF16: return 2;
      default:   return 1;
    endcase
  endfunction

  function automatic longint kept_of(input cmx_vec_desc_t desc, input longint row);
    longint limit;
    if (desc.opcode != VOP_SOFTMAX || !desc.causal) return desc.len;
    limit = row + longint'($signed(desc.mask_offset)) + 1;
    if (limit < 0) return 0;
    if (limit > desc.len) return desc.len;
    return limit;
  endfunction

  function automatic longint kept_beats(input cmx_vec_desc_t desc, input longint row);
    return (kept_of(desc, row) * bytes_of(desc.in_fmt) + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic longint y_beats(input cmx_vec_desc_t desc);
    return (longint'(desc.len) * bytes_of(desc.out_fmt) + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic longint param_total(input cmx_vec_desc_t desc);
    longint beats;
    beats = (longint'(desc.len) + 15) / 16;
    case (desc.opcode)
      VOP_LAYERNORM: return 2 * beats;
      VOP_RMSNORM: return beats;
      default: return 0;
    endcase
  endfunction

  function automatic logic [15:0] x_addr(input cmx_vec_desc_t desc, input longint row,
                                         input longint beat);
    return 16'(longint'(desc.x_base) + row * desc.x_stride + beat);
  endfunction

  function automatic bit data_code(input logic [7:0] code);
    return code == ST_OK || code == ST_READ_ERROR;
  endfunction

  // A SOFTMAX infinity takes the sign of t = x c, so a negative scale swaps the two
  function automatic logic [2:0] class_of(input logic [1:0] fmt, input logic [31:0] bits,
                                          input bit flip_sign);
    logic       sign;
    logic [7:0] exponent;
    logic       fraction;
    case (fmt)
      VFMT_FP32: begin
        sign     = bits[31];
        exponent = bits[30:23];
        fraction = |bits[22:0];
      end
      VFMT_BF16: begin
        sign     = bits[15];
        exponent = bits[14:7];
        fraction = |bits[6:0];
      end
      default: begin
        if (bits[6:0] == 7'h7F) return ClassNan;
        if (bits[6:3] != 4'h0) return ClassFinite;
        return (bits[2:0] != 3'h0) ? ClassSubnormal : ClassZero;
      end
    endcase
    if (exponent == 8'hFF) begin
      if (fraction) return ClassNan;
      return (sign ^ flip_sign) ? ClassNegInf : ClassPosInf;
    end
    if (exponent == 8'h00) return fraction ? ClassSubnormal : ClassZero;
    return ClassFinite;
  endfunction

  // ==========================================================================
  // Register view
  // ==========================================================================
  logic          [15:0] ring_base;
  logic          [ 6:0] ring_tail;
  logic          [ 6:0] ring_head;
  bit                   enable;
  logic          [11:0] read_addr;
  bit                   read_open;

  // doorbell position of each slot
  logic          [ 1:0] slot_position[Slots];
  cmx_vec_desc_t        slot_desc    [Slots];
  bit                   slot_known   [Slots];

  function automatic bit in_ring(input logic [15:0] addr);
    return addr >= ring_base && 32'(addr) < 32'(ring_base) + Slots;
  endfunction

  function automatic void note_tail(input logic [6:0] value);
    logic [6:0] move;
    logic [6:0] slot;
    move = value - ring_tail;
    if (move > 7'(Slots)) return;
    for (int i = 0; i < int'(move); i++) begin
      slot = ring_tail + 7'(i);
      if (i == 0) slot_position[slot[5:0]] = PosFirst;
      else if (i == int'(move) - 1) slot_position[slot[5:0]] = PosLast;
      else slot_position[slot[5:0]] = PosMiddle;
    end
    ring_tail = value;
  endfunction

  // ==========================================================================
  // Command in the data path
  // ==========================================================================
  // Descriptors read without error wait in ring order. The command whose
  // first statistics read, parameter read or write appears at the ports
  // becomes current, and the expected read sequences of its passes then
  // classify every read of it.
  typedef struct {
    int            slot;
    cmx_vec_desc_t desc;
  } queued_t;

  typedef struct {
    logic [2:0]    kind;
    logic [1:0]    position;
    longint        row;
    longint        beat;
    bit            current;
    cmx_vec_desc_t desc;
  } read_t;

  queued_t       queued      [$];
  read_t         open_a      [$];
  read_t         open_b      [$];

  bit            active;
  bit            aborted;
  int            cur_slot;
  cmx_vec_desc_t cur;
  longint        first_row;
  longint        last_row;
  longint        stats_row;
  longint        stats_beat;
  longint        out_row;
  longint        out_beat;
  bit            out_started;
  longint        params_read;
  bit            param_error;
  bit            skipped     [longint];
  bit            dropped     [longint];
  longint        writes_seen;

  // Next row that reads
  function automatic longint next_read_row(input longint row, input bit output_pass);
    while (row < longint'(cur.rows)) begin
      if (kept_beats(cur, row) != 0 && !(output_pass && (param_error || skipped.exists(row))))
        return row;
      row++;
    end
    return row;
  endfunction

  function automatic bit stats_done();
    return next_read_row(stats_row, 0) >= longint'(cur.rows);
  endfunction

  function automatic bit output_done();
    return next_read_row(out_row, 1) >= longint'(cur.rows);
  endfunction

  function automatic longint writes_expected();
    longint rows;
    if (param_error) return 0;
    rows = longint'(cur.rows) - longint'(skipped.size());
    return rows * y_beats(cur) - longint'(dropped.size());
  endfunction

  function automatic void start_command(input int index);
    cur_slot = queued[index].slot;
    cur      = queued[index].desc;
    for (int i = 0; i <= index; i++) void'(queued.pop_front());
    active      = 1;
    aborted     = 0;
    stats_row   = 0;
    stats_beat  = 0;
    out_row     = 0;
    out_beat    = 0;
    out_started = 0;
    params_read = 0;
    param_error = 0;
    writes_seen = 0;
    skipped.delete();
    dropped.delete();
    first_row = next_read_row(0, 0);
    last_row  = longint'(cur.rows) - 1;
    if (kept_beats(cur, last_row) == 0) last_row = -1;
  endfunction

  function automatic void end_command();
    active  = 0;
    aborted = 0;
  endfunction

  function automatic logic [1:0] row_position(input longint row, input longint beat);
    if (row == last_row && beat == kept_beats(cur, row) - 1) return PosLast;
    if (row == first_row && beat == 0) return PosFirst;
    return PosMiddle;
  endfunction

  function automatic logic [1:0] count_position(input longint index, input longint total);
    if (index == total - 1) return PosLast;
    if (index == 0) return PosFirst;
    return PosMiddle;
  endfunction

  function automatic read_t unknown_read();
    read_t read;
    read.kind     = KindUnknown;
    read.position = PosMiddle;
    read.row      = 0;
    read.beat     = 0;
    read.current  = 0;
    read.desc     = '0;
    return read;
  endfunction

  // Queued command starting at addr
  function automatic void start_at(input logic [15:0] addr, input bit port_b, input bit write);
    cmx_vec_desc_t desc;
    cmx_vec_desc_t running;
    longint        row;
    bit            found;
    running = cur;
    foreach (queued[i]) begin
      desc = queued[i].desc;
      cur  = desc;
      row  = next_read_row(0, 0);
      if (write) found = desc.y_base == addr;
      else if (port_b) found = param_total(desc) != 0 && desc.p_base == addr;
      else found = row < longint'(desc.rows) && x_addr(desc, row, 0) == addr;
      if (found) begin
        start_command(i);
        return;
      end
    end
    cur = running;
  endfunction

  // Port A read kinds
  function automatic read_t classify_a(input logic [15:0] addr);
    read_t  read;
    longint row;
    read = unknown_read();
    if (!active || aborted || stats_done()) start_at(addr, 0, 0);
    if (active && !stats_done()) begin
      row = next_read_row(stats_row, 0);
      if (row != stats_row) stats_beat = 0;
      stats_row = row;
      if (x_addr(cur, stats_row, stats_beat) == addr) begin
        read.kind     = KindStats;
        read.position = row_position(stats_row, stats_beat);
        read.row      = stats_row;
        read.beat     = stats_beat;
        read.current  = 1;
        read.desc     = cur;
        stats_beat++;
        if (stats_beat == kept_beats(cur, stats_row)) begin
          stats_row++;
          stats_beat = 0;
        end
        return read;
      end
    end
    if (in_ring(addr)) begin
      read.kind     = KindDescriptor;
      read.row      = longint'(addr - ring_base);
      read.position = slot_position[read.row];
    end
    return read;
  endfunction

  // Port B read kinds
  function automatic read_t classify_b(input logic [15:0] addr);
    read_t  read;
    longint row;
    read = unknown_read();
    if (!active || aborted || (params_read >= param_total(cur) && output_done()))
      start_at(addr, 1, 0);
    if (!active) return read;
    if (params_read < param_total(cur)) begin
      if (16'(longint'(cur.p_base) + params_read) == addr) begin
        read.kind     = KindParam;
        read.position = count_position(params_read, param_total(cur));
        read.current  = 1;
        params_read++;
      end
      return read;
    end
    row = next_read_row(out_row, 1);
    if (row >= longint'(cur.rows)) return read;
    if (row != out_row) out_beat = 0;
    out_row = row;
    if (x_addr(cur, out_row, out_beat) == addr) begin
      read.kind     = KindOutput;
      read.position = row_position(out_row, out_beat);
      read.row      = out_row;
      read.beat     = out_beat;
      read.current  = 1;
      read.desc     = cur;
      out_started   = 1;
      out_beat++;
      if (out_beat == kept_beats(cur, out_row)) begin
        out_row++;
        out_beat = 0;
      end
    end
    return read;
  endfunction

  // Output beats of an errored input beat
  function automatic void drop_beats(input longint row, input longint beat);
    longint per_in;
    longint per_out;
    longint first;
    longint last;
    per_in  = BeatBytes / bytes_of(cur.in_fmt);
    per_out = BeatBytes / bytes_of(cur.out_fmt);
    first   = beat * per_in;
    last    = (beat + 1) * per_in;
    if (last > longint'(cur.len)) last = cur.len;
    for (longint b = first / per_out; b <= (last - 1) / per_out; b++) dropped[row*DropRowKey+b] = 1;
  endfunction

  function automatic void sample_classes(input read_t read, input logic [255:0] data);
    int unsigned        bytes;
    int unsigned        per_beat;
    longint             index;
    logic        [31:0] bits;
    logic        [ 2:0] found;
    bit                 seen     [6];
    bytes    = bytes_of(read.desc.in_fmt);
    per_beat = BeatBytes / bytes;
    foreach (seen[i]) seen[i] = 0;
    for (int lane = 0; lane < int'(per_beat); lane++) begin
      index = read.beat * per_beat + lane;
      if (index >= kept_of(read.desc, read.row)) break;
      bits = 32'(data >> (8 * bytes * lane)) & 32'((64'd1 << (8 * bytes)) - 1);
      found =
          class_of(read.desc.in_fmt, bits, read.desc.opcode == VOP_SOFTMAX && read.desc.scale[31]);
      seen[found] = 1;
    end
    opcode = read.desc.opcode;
    for (int c = 0; c < 5; c++) begin
      if (seen[c]) begin
        elem_class = 3'(c);
        class_cg.sample();
      end
    end
  endfunction

  function automatic void take_response(input read_t read, input logic err,
                                        input logic [255:0] data);
    if (err && read.kind != KindUnknown) begin
      error_kind     = read.kind;
      error_position = read.position;
      read_error_cg.sample();
    end
    if (!read.current || !active) return;
    case (read.kind)
      KindStats: begin
        if (err) skipped[read.row] = 1;
        else sample_classes(read, data);
      end
      KindOutput: if (err) drop_beats(read.row, read.beat);
      KindParam: if (err) param_error = 1;
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Retired commands
  // ==========================================================================
  function automatic void sample_retired(input int slot, input logic [7:0] code);
    cmx_vec_desc_t desc;
    longint        per_beat;
    bit            rows_seen[3];
    longint        kept;
    if (!slot_known[slot] || !data_code(code)) return;
    desc       = slot_desc[slot];
    opcode     = desc.opcode;
    in_fmt     = desc.in_fmt;
    out_fmt    = desc.out_fmt;
    nan_policy = desc.nan_policy;
    format_cg.sample();

    per_beat = BeatBytes / bytes_of(desc.in_fmt);
    if (desc.len == VecMaxLenSoftmax) len_class = LenMax;
    else if (desc.len == 1) len_class = LenOne;
    else if (desc.len < per_beat) len_class = LenShort;
    else if (desc.len % per_beat == 0) len_class = LenWhole;
    else len_class = LenPartial;
    length_cg.sample();

    if (desc.opcode == VOP_SOFTMAX && desc.causal) begin
      foreach (rows_seen[i]) rows_seen[i] = 0;
      for (longint row = 0; row < longint'(desc.rows); row++) begin
        kept = kept_of(desc, row);
        if (kept == 0) rows_seen[RowMasked] = 1;
        else if (kept < longint'(desc.len)) rows_seen[RowPartial] = 1;
        else rows_seen[RowKept] = 1;
      end
      for (int i = 0; i < 3; i++) begin
        if (rows_seen[i]) begin
          row_mask = 2'(i);
          causal_cg.sample();
        end
      end
    end

    if (desc.in_place && desc.y_base == desc.x_base) begin
      in_place_narrow = bytes_of(desc.out_fmt) < bytes_of(desc.in_fmt);
      in_place_cg.sample();
    end
  endfunction

  // Slots retired by a head move
  function automatic void note_head(input logic [6:0] value);
    logic [6:0] move;
    logic [6:0] slot;
    move = value - ring_head;
    if (move > 7'(Slots)) begin
      ring_head = value;
      return;
    end
    for (int i = 0; i < int'(move); i++) begin
      slot = ring_head + 7'(i);
      if (active && int'(slot[5:0]) == cur_slot) end_command();
      for (int q = queued.size() - 1; q >= 0; q--)
      if (queued[q].slot == int'(slot[5:0])) queued.delete(q);
    end
    ring_head = value;
  endfunction

  // ==========================================================================
  // Phase at an abort
  // ==========================================================================
  function automatic logic [2:0] phase_now();
    if (!active) return (ring_head == ring_tail && open_a.size() == 0) ? PhaseIdle : PhaseOther;
    if (params_read < param_total(cur)) return PhaseParam;
    if (!out_started) return PhaseStats;
    if (!stats_done() || !output_done()) return PhaseOutput;
    return PhaseLastWrites;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    read_t read;
    int    slot;
    int    word;

    if (ifc.in_reset) begin
      queued.delete();
      open_a.delete();
      open_b.delete();
      active    = 0;
      aborted   = 0;
      ring_base = '0;
      ring_tail = '0;
      ring_head = '0;
      enable    = 0;
      read_open = 0;
    end else begin
      // register writes, in the cycle the write is taken
      if (axil_req.aw_valid && ifc.axil_rsp.aw_ready) begin
        case (axil_req.aw_addr)
          RegCtrl: begin
            if (axil_req.w_data[CtrlAbortBit]) begin
              if (!aborted) begin
                abort_phase = phase_now();
                abort_cg.sample();
              end
              aborted = active;
              enable  = 0;
            end else begin
              enable = axil_req.w_data[CtrlEnableBit];
              if (enable && aborted) end_command();
            end
          end
          RegRingBase: if (!enable) ring_base = {axil_req.w_data[15:6], 6'h0};
          RegRingTail: note_tail(axil_req.w_data[6:0]);
          default: ;
        endcase
      end

      // register reads, paired with their R beat
      if (axil_req.ar_valid && ifc.axil_rsp.ar_ready) begin
        read_addr = axil_req.ar_addr;
        read_open = 1;
      end
      if (read_open && ifc.axil_rsp.r_valid && axil_req.r_ready) begin
        read_open = 0;
        if (ifc.axil_rsp.r_resp == AxiRespOkay) begin
          if (read_addr == RegRingHead) note_head(ifc.axil_rsp.r_data[6:0]);
          if (read_addr == RegRingBase) ring_base = ifc.axil_rsp.r_data[15:0];
          if (read_addr >= RegStatusTable && read_addr[3:2] == 2'd0) begin
            slot = int'(read_addr - RegStatusTable) / 16;
            sample_retired(slot, ifc.axil_rsp.r_data[7:0]);
          end
        end
      end

      // read responses, in order per port
      if (rd_a_rsp_valid && open_a.size() != 0) begin
        read = open_a.pop_front();
        if (read.kind == KindDescriptor) begin
          slot = int'(read.row);
          if (rd_a_rsp.err) begin
            slot_known[slot] = 0;
          end else begin
            slot_desc[slot]  = cmx_vec_desc_t'(rd_a_rsp.data);
            slot_known[slot] = 1;
            queued.push_back('{slot: slot, desc: cmx_vec_desc_t'(rd_a_rsp.data)});
          end
        end
        take_response(read, rd_a_rsp.err, rd_a_rsp.data);
      end
      if (rd_b_rsp_valid && open_b.size() != 0) begin
        read = open_b.pop_front();
        take_response(read, rd_b_rsp.err, rd_b_rsp.data);
      end

      // read requests, in the cycle they are taken
      if (ifc.rd_a_req_valid && ifc.rd_a_req_ready) begin
        open_a.push_back(classify_a(ifc.rd_a_req.addr));
      end
      if (ifc.rd_b_req_valid && ifc.rd_b_req_ready) open_b.push_back(classify_b(ifc.rd_b_req.addr));

      // writes, and the end of the command at its last write
      if (ifc.wr_req_valid && ifc.wr_req_ready) begin
        if (!active) start_at(ifc.wr_req.addr, 0, 1);
        if (active) writes_seen++;
      end
      if (active && !aborted && params_read >= param_total(
              cur
          ) && stats_done() && output_done() && writes_seen >= writes_expected())
        end_command();

      // occupancy
      if (stats_fifo_count == ($bits(stats_fifo_count))'(Cfg.stats_slots)) begin
        full_kind = 2'd0;
        full_cg.sample();
      end
      if (out_buffer_count == ($bits(
              out_buffer_count
          ))'(Cfg.out_depth) && ifc.wr_req_valid && !ifc.wr_req_ready) begin
        full_kind = 2'd1;
        full_cg.sample();
      end
      if (credits_held_a == ($bits(credits_held_a))'(Cfg.rd_outstanding)) begin
        full_kind = 2'd2;
        full_cg.sample();
      end
      if (credits_held_b == ($bits(credits_held_b))'(Cfg.rd_outstanding)) begin
        full_kind = 2'd3;
        full_cg.sample();
      end
    end
  end

endmodule
