// ============================================================================
// tb_env.svh : top-level test environment and command scoreboard
// ============================================================================
class tb_env #(
    parameter int unsigned Dim = 8
);

  localparam logic [1:0] RespLost = 2'b11;
  localparam int unsigned MaxOpen = 32;

  virtual tb_cmx_if vif;

  // ==========================================================================
  // Run settings and failure reporting
  // ==========================================================================
  string            test_name;
  int unsigned      seed;
  longint unsigned  max_cycles;
  string            trace_path;
  int unsigned      error_count;
  string            result_note;
  bit               test_done;

  function automatic void fail(input string message);
    error_count++;
    if (error_count <= 40) $display("ERROR cycle %0d: %s", vif.cycle, message);
  endfunction


  // ==========================================================================
  // AXI4-Lite driver
  // ==========================================================================
  int unsigned axil_gap_max;
  int unsigned axil_ready_gap_max;

  // Ticket locks keep the channels fair between the tracker and the tests
  int unsigned wr_ticket_next;
  int unsigned wr_ticket_serving;
  int unsigned rd_ticket_next;
  int unsigned rd_ticket_serving;

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, output longint unsigned taken,
                            input int gap = -1);
    int unsigned ticket;
    int unsigned idle;
    int unsigned hold;
    bit          accepted;
    bit          finished;

    ticket = wr_ticket_next++;
    while (wr_ticket_serving != ticket) @(posedge vif.clk);
    idle = (gap >= 0) ? gap : $urandom_range(axil_gap_max, 0);
    repeat (idle) @(posedge vif.clk);

    // w_strb is ignored by the slave, so it is sometimes driven at random
    vif.aw_addr  <= addr;
    vif.w_data   <= data;
    vif.w_strb   <= ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;
    vif.aw_valid <= 1'b1;
    vif.w_valid  <= 1'b1;
    vif.b_ready  <= 1'b1;
    resp     = RespLost;
    taken    = 0;
    hold     = 0;
    accepted = 0;
    finished = 0;
    while (!finished) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        finished = 1;
      end else if (!accepted) begin
        if (vif.axil_rsp.aw_ready && vif.axil_rsp.w_ready) begin
          accepted = 1;
          taken    = vif.cycle;
          vif.aw_valid <= 1'b0;
          vif.w_valid  <= 1'b0;
          note_write_taken(addr, data);
          if (axil_ready_gap_max != 0) hold = $urandom_range(axil_ready_gap_max, 0);
          if (hold != 0) vif.b_ready <= 1'b0;
        end
      end else if (hold != 0) begin
        hold--;
        if (hold == 0) vif.b_ready <= 1'b1;
      end else if (vif.axil_rsp.b_valid) begin
        resp     = vif.axil_rsp.b_resp;
        finished = 1;
      end
    end
    vif.aw_valid <= 1'b0;
    vif.w_valid  <= 1'b0;
    vif.b_ready  <= 1'b0;
    wr_ticket_serving++;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, output longint unsigned taken,
                           input int gap = -1);
    int unsigned ticket;
    int unsigned idle;
    int unsigned hold;
    bit          accepted;
    bit          finished;

    ticket = rd_ticket_next++;
    while (rd_ticket_serving != ticket) @(posedge vif.clk);
    idle = (gap >= 0) ? gap : $urandom_range(axil_gap_max, 0);
    repeat (idle) @(posedge vif.clk);

    vif.ar_addr  <= addr;
    vif.ar_valid <= 1'b1;
    vif.r_ready  <= 1'b1;
    resp     = RespLost;
    data     = '0;
    taken    = 0;
    hold     = 0;
    accepted = 0;
    finished = 0;
    while (!finished) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        finished = 1;
      end else if (!accepted) begin
        if (vif.axil_rsp.ar_ready) begin
          accepted = 1;
          taken    = vif.cycle;
          vif.ar_valid <= 1'b0;
          if (axil_ready_gap_max != 0) hold = $urandom_range(axil_ready_gap_max, 0);
          if (hold != 0) vif.r_ready <= 1'b0;
        end
      end else if (hold != 0) begin
        hold--;
        if (hold == 0) vif.r_ready <= 1'b1;
      end else if (vif.axil_rsp.r_valid) begin
        data     = vif.axil_rsp.r_data;
        resp     = vif.axil_rsp.r_resp;
        finished = 1;
      end
    end
    vif.ar_valid <= 1'b0;
    vif.r_ready  <= 1'b0;
    rd_ticket_serving++;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input int gap = -1);
    logic            [1:0] resp;
    longint unsigned       taken;
    axil_write(addr, data, resp, taken, gap);
    if (resp != AxiRespOkay) fail($sformatf("write 0x%03x answered %0d", addr, resp));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input int gap = -1);
    logic            [1:0] resp;
    longint unsigned       taken;
    axil_read(addr, data, resp, taken, gap);
    if (resp != AxiRespOkay) fail($sformatf("read 0x%03x answered %0d", addr, resp));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] value;
    reg_read(addr, value);
    if ((value & mask) != (expected & mask))
      fail(
          $sformatf(
          "register 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)", addr, value, expected, mask
          ));
  endtask

  // ==========================================================================
  // Software view of the engine
  // ==========================================================================
  logic [15:0] ring_base;
  logic [ 6:0] sw_tail;
  logic [ 6:0] staged_tail;
  bit          abort_quiet;
  bit          ring_only;
  bit          abort_allowed;

  // Requests may resume from the cycle after an ENABLE write is taken
  function automatic void note_write_taken(input logic [11:0] addr, input logic [31:0] data);
    if (addr == RegCtrl && !data[CtrlAbortBit] && data[CtrlEnableBit]) abort_quiet = 0;
  endfunction

  // ==========================================================================
  // Command tracking
  // ==========================================================================
  logic            [  6:0] head_seen;
  longint unsigned         head_last_same;
  bit                      tracker_on;

  bit                      exec_done      [RingSlots];
  int                      exp_code       [RingSlots];
  bit              [127:0] exp_entry      [RingSlots];
  int                      intent_code    [RingSlots];
  int                      region_lo      [RingSlots];
  int                      region_hi      [RingSlots];
  bit                      entry_pending  [RingSlots];
  logic            [ 31:0] entry_word0    [RingSlots];
  int                      dut_code       [RingSlots];
  longint unsigned         retire_after   [RingSlots];
  int                      pending_entries[        $];
  int unsigned             entries_open;
  int                      reset_epoch;
  int                      compare_lo     [        $];
  int                      compare_hi     [        $];
  int unsigned             retired;
  int unsigned             retired_errors;

  function automatic bit data_code(input int code);
    return code == ST_OK || code == ST_READ_ERROR || code < 0;
  endfunction

  // Runs a slot on the golden image. Slots must reach this in ring order.
  function automatic void ensure_exec(input int slot);
    bit [127:0] entry;
    int         lo;
    int         hi;
    if (exec_done[slot]) return;
    exp_code[slot]  = cmx_model_exec(int'(ring_base), slot, entry);
    exp_entry[slot] = entry;
    exec_done[slot] = 1;
    cmx_model_region(slot, lo, hi);
    region_lo[slot] = lo;
    region_hi[slot] = hi;
    if (exp_code[slot] < 0) fail($sformatf("model could not run slot %0d", slot));
    if (intent_code[slot] >= 0 && exp_code[slot] != intent_code[slot])
      fail($sformatf(
           "slot %0d: model gives %s but the test meant %s",
           slot,
           code_name(
               exp_code[slot]
           ),
           code_name(
               intent_code[slot]
           )
           ));
    if (intent_code[slot] < 0 && !data_code(exp_code[slot]))
      fail($sformatf(
           "slot %0d: model rejects a command the test meant to run (%s)",
           slot,
           code_name(
               exp_code[slot]
           )
           ));
  endfunction

  // Malformed commands never write, so the owner of a write is the first
  // data command at or after the head.
  function automatic int write_owner();
    logic [6:0] index;
    index = head_seen;
    while (index != sw_tail) begin
      ensure_exec(int'(index[5:0]));
      if (data_code(exp_code[index[5:0]])) return int'(index[5:0]);
      index = index + 1;
    end
    return -1;
  endfunction

  task automatic read_entry_word(input int slot, input int word, output logic [31:0] value);
    logic            [1:0] resp;
    longint unsigned       taken;
    axil_read(RegStatusTable + 12'(16 * slot + 4 * word), value, resp, taken, 0);
    if (resp == AxiRespSlvErr)
      fail($sformatf("status entry %0d word %0d answered SLVERR", slot, word));
  endtask

  task automatic note_head(input logic [6:0] head, input longint unsigned taken);
    logic [6:0] advance;
    logic [6:0] waiting;
    logic [6:0] first;
    int         slot;
    int         epoch;

    if (head == head_seen) begin
      head_last_same = taken;
      return;
    end
    advance = head - head_seen;
    waiting = sw_tail - head_seen;
    if (advance > waiting) begin
      fail($sformatf("RING_HEAD moved from %0d to %0d, past the tail %0d", head_seen, head, sw_tail
           ));
      head_seen = head;
      return;
    end

    // retire in ring order
    first = head_seen;
    for (int i = 0; i < int'(advance); i++) begin
      slot = int'(7'(first + i) & 7'h3F);
      ensure_exec(slot);
      retire_after[slot]  = head_last_same;
      entry_pending[slot] = 1;
      entries_open++;
    end
    head_seen      = head;
    head_last_same = taken;

    // The trace takes the result region now, before the next command can write
    epoch          = reset_epoch;
    for (int i = 0; i < int'(advance); i++) begin
      slot = int'(7'(first + i) & 7'h3F);
      read_entry_word(slot, 0, entry_word0[slot]);
      if (epoch != reset_epoch) return;
      dut_code[slot] = int'(entry_word0[slot][7:0]);
      cmx_trace_retire_code(slot, dut_code[slot]);
      pending_entries.push_back(slot);
    end
  endtask

  function automatic string entry_text(input logic [127:0] entry);
    return $sformatf(
        "%s flags %02x suppressed %0d nan %0d subnormal %0d saturated %0d",
        code_name(
            int'(entry[7:0])
        ),
        entry[15:8],
        entry[31:16],
        entry[63:32],
        entry[95:64],
        entry[127:96]
    );
  endfunction

  task automatic check_entry(input int slot);
    logic [127:0] seen;
    logic [ 31:0] word;
    int           code;
    int           epoch;

    // A reset ends the check at once, so that no read of the old entry can
    // take the first cycles after the release from the test
    epoch      = reset_epoch;
    seen[31:0] = entry_word0[slot];
    for (int w = 1; w < 4; w++) begin
      read_entry_word(slot, w, word);
      if (epoch != reset_epoch) return;
      seen[32*w+:32] = word;
    end
    code = int'(seen[7:0]);

    if (code == ST_ABORTED) begin
      if (!abort_allowed) fail($sformatf("slot %0d retired ABORTED without an abort", slot));
      if (data_code(exp_code[slot])) cmx_model_take_dut(region_lo[slot], region_hi[slot]);
    end else begin
      if (seen != exp_entry[slot])
        fail($sformatf(
             "slot %0d status %s, expected %s", slot, entry_text(seen), entry_text(exp_entry[slot])
             ));
      if (data_code(exp_code[slot]) && code == exp_code[slot]) begin
        if (cmx_model_check_complete(slot) != 0)
          fail($sformatf("slot %0d retired with result bytes never written", slot));
        compare_lo.push_back(region_lo[slot]);
        compare_hi.push_back(region_hi[slot]);
      end else if (data_code(exp_code[slot])) begin
        cmx_model_take_dut(region_lo[slot], region_hi[slot]);
      end
    end
    retired++;
    if (code != ST_OK) retired_errors++;
    exec_done[slot]     = 0;
    entry_pending[slot] = 0;
    entries_open--;
  endtask

  task automatic tracker();
    logic            [31:0] value;
    logic            [ 1:0] resp;
    longint unsigned        taken;
    int                     epoch;
    forever begin
      if (!tracker_on || vif.in_reset) begin
        @(posedge vif.clk);
      end else begin
        // a read that spans a reset or a pause is dropped
        epoch = reset_epoch;
        axil_read(RegRingHead, value, resp, taken, 0);
        if (epoch == reset_epoch && tracker_on) begin
          if (resp == AxiRespOkay) begin
            note_head(value[6:0], taken);
            if (pending_entries.size() != 0 && epoch == reset_epoch)
              check_entry(pending_entries.pop_front());
          end else if (resp != RespLost) begin
            fail("RING_HEAD read answered SLVERR");
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Port monitors
  // ==========================================================================
  longint unsigned last_write_cycle;
  int unsigned     desc_reads       [RingSlots];

  // Accepted writes and reads, kept while a test asks for them
  typedef struct {
    longint unsigned cycle;
    logic [15:0]     addr;
    logic [31:0]     strb;
  } write_seen_t;

  bit              write_logging;
  write_seen_t     write_log        [$];
  logic            [15:0] read_log_a[$];
  logic            [15:0] read_log_b[$];

  function automatic bit in_ring(input logic [15:0] addr);
    return addr >= ring_base && 32'(addr) < 32'(ring_base) + RingSlots;
  endfunction

  function automatic void check_write(input logic [15:0] addr, input logic [31:0] strb);
    int owner;
    owner = write_owner();
    if (owner < 0) begin
      fail($sformatf("write to 0x%04x with no command running", addr));
    end else if (cmx_model_check_write(owner, int'(addr), strb) != 0) begin
      fail($sformatf(
           "write to 0x%04x strobe %08x is not a result byte of slot %0d", addr, strb, owner));
    end
    last_write_cycle = vif.cycle;
    if (write_logging) write_log.push_back('{cycle: vif.cycle, addr: addr, strb: strb});
  endfunction

  // Called at every clock edge with the values of the cycle that ends. The
  // first two edges after power-up are skipped, because flops whose reset net
  // starts low under random initial state see no reset edge before them.
  function automatic void monitor_cycle();
    if (!test_done && vif.cycle >= max_cycles) begin
      $display("FAIL %s dim=%0d seed=%0d: watchdog expired after %0d cycles", test_name, Dim, seed,
               vif.cycle);
      $finish;
    end
    if (vif.cycle > 2 && !test_done) begin
      if (vif.in_reset) begin
        if (vif.rd_a_req_valid || vif.rd_b_req_valid || vif.wr_req_valid)
          fail("request presented in reset");
        if (vif.axil_rsp.aw_ready || vif.axil_rsp.w_ready || vif.axil_rsp.ar_ready ||
            vif.axil_rsp.b_valid || vif.axil_rsp.r_valid)
          fail("AXI4-Lite handshake or response in reset");
      end else begin
        if (abort_quiet && (vif.rd_a_req_valid || vif.rd_b_req_valid || vif.wr_req_valid))
          fail("request presented after ABORT_DONE before ENABLE was set");
        if (ring_only) begin
          if (vif.rd_a_req_valid && !in_ring(vif.rd_a_req.addr))
            fail($sformatf("read 0x%04x outside the ring", vif.rd_a_req.addr));
          if (vif.rd_b_req_valid) fail("read port B used while only descriptors may be read");
          if (vif.wr_req_valid) fail("write presented while only descriptors may be read");
        end
        if (vif.open_a > MaxOpen) fail($sformatf("%0d reads open on port A", vif.open_a));
        if (vif.open_b > MaxOpen) fail($sformatf("%0d reads open on port B", vif.open_b));
        if (vif.wr_req_valid && vif.wr_req_ready) check_write(vif.wr_req.addr, vif.wr_req.strb);
        if (vif.rd_a_req_valid && vif.rd_a_req_ready && in_ring(vif.rd_a_req.addr))
          desc_reads[vif.rd_a_req.addr-ring_base]++;
        if (write_logging && vif.rd_a_req_valid && vif.rd_a_req_ready)
          read_log_a.push_back(vif.rd_a_req.addr);
        if (write_logging && vif.rd_b_req_valid && vif.rd_b_req_ready)
          read_log_b.push_back(vif.rd_b_req.addr);
      end
    end
  endfunction

  // ==========================================================================
  // Checker declarations
  // ==========================================================================
  // The NumPy checker takes integer inputs with an INT8 output, the FP8
  // checker E4M3 inputs or a float output. Each checks only the commands that
  // both the model and the engine retire OK, so a test declares at least that
  // many of each and a checker that finds fewer fails the run.
  bit          checked_declared;
  int unsigned declared_int;
  int unsigned declared_fp8;

  // Data commands staged with intent OK or -1, by the checker that takes them
  int unsigned staged_int;
  int unsigned staged_fp8;

  function automatic bit fp8_checked(input cmx_desc_t desc);
    return desc.in_fmt == IN_E4_E4 || desc.out_fmt != OUT_I8;
  endfunction

  function automatic void declare_checked(input int unsigned int_commands,
                                          input int unsigned fp8_commands);
    if (checked_declared) fail("checked commands declared twice");
    checked_declared = 1;
    declared_int     = int_commands;
    declared_fp8     = fp8_commands;
  endfunction

  // The model writes the trace through its own handle, so the line is appended
  // once the model has closed it
  function automatic void write_declaration();
    int file;
    if (!checked_declared) return;
    file = $fopen(trace_path, "a");
    if (file == 0) begin
      fail($sformatf("cannot append to the trace %s", trace_path));
      return;
    end
    $fdisplay(file, "declare %0d %0d", declared_int, declared_fp8);
    $fclose(file);
  endfunction

  // ==========================================================================
  // Engine control
  // ==========================================================================
  task automatic engine_start(input logic [15:0] base, input logic [3:0] int_enable = 4'h0);
    ring_base = base;
    reg_write(RegRingBase, 32'(base));
    reg_write(RegIntEnable, 32'(int_enable));
    reg_write(RegCtrl, 32'h1);
  endtask

  // Places a descriptor in the next slot without ringing the doorbell
  task automatic stage(input cmx_desc_t desc, input int intent = -1);
    int slot;
    slot = int'(staged_tail[5:0]);
    while (entry_pending[slot] || 7'(staged_tail - head_seen) >= 7'(RingSlots)) @(posedge vif.clk);
    cmx_spad_poke(int'(ring_base) + slot, desc);
    intent_code[slot] = intent;
    exec_done[slot]   = 0;
    staged_tail       = staged_tail + 1;
    if (intent < 0 || intent == ST_OK) begin
      if (fp8_checked(desc)) staged_fp8++;
      else staged_int++;
    end
  endtask

  task automatic doorbell(output longint unsigned taken, input int gap = -1);
    logic [1:0] resp;
    sw_tail = staged_tail;
    axil_write(RegRingTail, 32'(staged_tail), resp, taken, gap);
    if (resp != AxiRespOkay) fail("RING_TAIL write answered SLVERR");
  endtask

  task automatic submit(input cmx_desc_t desc, input int intent = -1);
    longint unsigned taken;
    stage(desc, intent);
    doorbell(taken);
  endtask

  function automatic bit all_retired();
    return head_seen == sw_tail && entries_open == 0;
  endfunction

  task automatic wait_retired(input longint unsigned limit = 2_000_000);
    longint unsigned start;
    start = vif.cycle;
    while (!all_retired()) begin
      @(posedge vif.clk);
      if (vif.cycle - start > limit) begin
        fail($sformatf(
             "commands did not retire within %0d cycles (head %0d, tail %0d)",
             limit,
             head_seen,
             sw_tail
             ));
        return;
      end
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  task automatic wait_irq(output longint unsigned seen, input longint unsigned limit);
    longint unsigned start;
    start = vif.cycle;
    seen  = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.irq) begin
        seen = vif.cycle;
        return;
      end
      if (vif.cycle - start > limit) begin
        fail($sformatf("no interrupt within %0d cycles", limit));
        return;
      end
    end
  endtask

  // Abort with ABORT_DONE as the only enabled interrupt cause
  task automatic abort_engine(output longint unsigned taken, output longint unsigned done,
                              input bit with_enable = 0, input longint unsigned limit = 5000);
    logic [1:0] resp;
    abort_allowed = 1;
    axil_write(RegCtrl, 32'h2 | 32'(with_enable), resp, taken, 0);
    if (resp != AxiRespOkay) fail("CTRL abort write answered SLVERR");
    wait_irq(done, limit);
    abort_quiet = 1;
  endtask

  task automatic clear_interrupts();
    reg_write(RegIntStatus, 32'hF);
  endtask

  // Resets the engine. Returns right after the edge that releases it.
  task automatic pulse_reset(input int unsigned hold_cycles);
    tracker_on = 0;
    #0.4 vif.rst_n = 1'b0;
    reset_epoch++;
    $display("RESET asserted in cycle %0d", vif.cycle);
    repeat (hold_cycles) @(posedge vif.clk);
    #0.6 vif.rst_n = 1'b1;
    @(posedge vif.clk);
    @(posedge vif.clk);

    // commands in flight are lost and their results are undefined
    for (int slot = 0; slot < int'(RingSlots); slot++) begin
      if (exec_done[slot] && data_code(exp_code[slot]))
        cmx_model_take_dut(region_lo[slot], region_hi[slot]);
      exec_done[slot]     = 0;
      entry_pending[slot] = 0;
    end
    pending_entries.delete();
    entries_open   = 0;
    head_seen      = 0;
    head_last_same = vif.cycle;
    sw_tail        = 0;
    staged_tail    = 0;
    ring_base      = 0;
    abort_quiet    = 0;
    retired        = 0;
    retired_errors = 0;
  endtask

  // ==========================================================================
  // Scratchpad allocation and operand fill
  // ==========================================================================
  int unsigned alloc_next;
  int unsigned alloc_limit;

  function automatic void alloc_range(input int unsigned lo, input int unsigned hi);
    alloc_next  = lo;
    alloc_limit = hi;
  endfunction

  function automatic int unsigned alloc(input longint beats);
    int unsigned base;
    base       = alloc_next;
    alloc_next = alloc_next + int'(beats) + $urandom_range(2, 0);
    if (alloc_next > alloc_limit) begin
      fail($sformatf("test data does not fit: %0d beats at 0x%04x", beats, base));
      alloc_next = alloc_limit;
    end
    return base;
  endfunction

  // Element kinds for operand fill
  typedef enum int {
    ELEM_INT8,
    ELEM_E4M3,
    ELEM_CONST
  } elem_kind_e;

  typedef struct {
    elem_kind_e  kind;
    int unsigned nan_pm;
    int unsigned sub_pm;
    logic [7:0]  value;
  } elem_t;

  function automatic logic [7:0] draw_elem(input elem_t elem);
    case (elem.kind)
      ELEM_E4M3: return random_e4m3(elem.nan_pm, elem.sub_pm);
      ELEM_CONST: return elem.value;
      default: return 8'($urandom);
    endcase
  endfunction

  // Fills a strided matrix of byte elements. Bytes outside the elements get
  // random values so that masking faults show up.
  function automatic void fill_matrix(input longint base, input longint rows, input longint stride,
                                      input longint row_bytes, input elem_t elem);
    beat_t  image  [];
    longint span;
    longint offset;
    span  = (rows - 1) * stride + ceil_div(row_bytes, 32);
    image = new[span];
    for (longint b = 0; b < span; b++) image[b] = random_beat();
    for (longint r = 0; r < rows; r++) begin
      for (longint c = 0; c < row_bytes; c++) begin
        offset = (r * stride + c / 32);
        image[offset][8*(c%32)+:8] = draw_elem(elem);
      end
      if (stride == 0) break;
    end
    for (longint b = 0; b < span; b++) cmx_spad_poke(int'(base + b), image[b]);
  endfunction

  function automatic void poke_const(input longint base, input longint beats, input beat_t value);
    for (longint b = 0; b < beats; b++) cmx_spad_poke(int'(base + b), value);
  endfunction

  function automatic void poke_random(input longint base, input longint beats);
    for (longint b = 0; b < beats; b++) cmx_spad_poke(int'(base + b), random_beat());
  endfunction

  // Parameter record fields
  typedef struct {
    int         bias;
    shortint    scale;
    logic [5:0] shift;
  } param_t;

  function automatic void poke_params(input longint base, input param_t params[]);
    beat_t  image [];
    longint beats;
    int     n;
    beats = ceil_div(params.size(), 4);
    image = new[beats];
    for (longint b = 0; b < beats; b++) image[b] = random_beat();
    n = params.size();
    for (int i = 0; i < n; i++) begin
      // bits 7:6 of the shift byte and the reserved byte carry noise
      image[i/4][64*(i%4)+:64] = {
        8'($urandom), 2'($urandom), params[i].shift, params[i].scale, params[i].bias
      };
    end
    for (longint b = 0; b < beats; b++) cmx_spad_poke(int'(base + b), image[b]);
  endfunction

  // Parameters that keep each output format in an interesting range
  function automatic void random_params(input cmx_desc_t desc, output param_t params[]);
    int          acc_bits;
    int          scale_bits;
    int          shift;
    int          bias_bits;
    int unsigned n;
    n      = desc.n;
    params = new[n];
    case (desc.in_fmt)
      IN_I8_I4: acc_bits = 9 + clog2_int(k_total(desc)) / 2;
      IN_E4_E4: acc_bits = 32 + clog2_int(k_total(desc)) / 2;
      default:  acc_bits = 13 + clog2_int(k_total(desc)) / 2;
    endcase
    for (int i = 0; i < int'(n); i++) begin
      scale_bits = $urandom_range(15, 4);
      params[i].scale = shortint'($urandom_range((1 << scale_bits) - 1, 1 << (scale_bits - 1)));
      if ($urandom_range(1, 0)) params[i].scale = -params[i].scale;
      if (desc.out_fmt == OUT_I8) shift = acc_bits + scale_bits - 6 + $urandom_range(2, 0) - 1;
      else shift = $urandom_range(24, 0);
      if (shift < 0) shift = 0;
      if (shift > 63) shift = 63;
      params[i].shift = 6'(shift);
      bias_bits = (acc_bits > 30) ? 30 : acc_bits;
      params[i].bias = $urandom_range(3, 0) == 0 ? 0 :
          int'($urandom_range((1 << bias_bits) - 1, 0)) - (1 << (bias_bits - 1));
    end
  endfunction

  function automatic void fill_params(input cmx_desc_t desc);
    param_t params[];
    random_params(desc, params);
    poke_params(desc.p_base, params);
  endfunction

  // ==========================================================================
  // Command builders
  // ==========================================================================
  function automatic elem_t elem_for(input int unsigned in_fmt, input int unsigned nan_pm = 0,
                                     input int unsigned sub_pm = 0);
    elem_t elem;
    elem.kind   = (in_fmt == IN_E4_E4) ? ELEM_E4M3 : ELEM_INT8;
    elem.nan_pm = nan_pm;
    elem.sub_pm = sub_pm;
    elem.value  = 8'h00;
    return elem;
  endfunction

  function automatic int unsigned pad_stride(input longint row_beats);
    longint stride;
    stride = row_beats + (($urandom_range(3, 0) == 0) ? $urandom_range(2, 1) : 0);
    return (stride > 4095) ? int'(row_beats) : int'(stride);
  endfunction

  function automatic void random_clamps(inout cmx_desc_t desc);
    desc.clamp_lo_en = ($urandom_range(3, 0) == 0);
    desc.clamp_hi_en = ($urandom_range(3, 0) == 0);
    desc.clamp_lo    = 16'($urandom);
    desc.clamp_hi    = 16'($urandom);
    if (desc.out_fmt == OUT_I8) begin
      desc.clamp_lo = 16'($signed($urandom_range(200, 0)) - 150);
      desc.clamp_hi = 16'($signed($urandom_range(200, 0)) - 50);
    end
  endfunction

  // Allocates and fills a GEMM. Operands are random of the input format.
  function automatic cmx_desc_t make_gemm(
      input int unsigned m, input int unsigned n, input int unsigned k,
      input int unsigned in_fmt = IN_I8_I8, input int unsigned out_fmt = OUT_I8,
      input int unsigned nan_pm = 0, input int unsigned sub_pm = 0);
    cmx_desc_t desc;
    desc            = '0;
    desc.opcode     = OP_GEMM;
    desc.in_fmt     = 2'(in_fmt);
    desc.out_fmt    = 2'(out_fmt);
    desc.nan_policy = 1'($urandom);
    desc.m          = 13'(m);
    desc.n          = 13'(n);
    desc.w2.gemm.k  = 17'(k);
    desc.a_stride   = 12'(pad_stride(a_row_beats(desc)));
    desc.b_stride   = 12'(pad_stride(b_row_beats(desc)));
    desc.c_stride   = 12'(pad_stride(c_row_beats(desc)));
    desc.a_base     = 16'(alloc(a_end(desc)));
    desc.b_base     = 16'(alloc(b_end(desc)));
    desc.c_base     = 16'(alloc(c_end(desc)));
    desc.p_base     = 16'(alloc(p_beats(desc)));
    fill_matrix(desc.a_base, m, desc.a_stride, k, elem_for(in_fmt, nan_pm, sub_pm));
    fill_matrix(desc.b_base, k, desc.b_stride, ceil_div(longint'(n) * b_bits(in_fmt), 8), elem_for(
                in_fmt, nan_pm, sub_pm));
    poke_random(desc.c_base, c_end(desc) - desc.c_base);
    fill_params(desc);
    return desc;
  endfunction

  // Allocates and fills a CONV with output rows and columns that fit the image
  function automatic cmx_desc_t make_conv(
      input int unsigned height, input int unsigned width, input int unsigned ch,
      input int unsigned n, input int unsigned kh, input int unsigned kw, input int unsigned stride,
      input int unsigned dilation, input int unsigned pad_top, input int unsigned pad_left,
      input int unsigned in_fmt = IN_I8_I8, input int unsigned out_fmt = OUT_I8);
    cmx_desc_t desc;
    int        reach_h;
    int        reach_w;
    int        oh;
    int        ow;
    reach_h = int'(dilation) * (int'(kh) - 1) + 1;
    reach_w = int'(dilation) * (int'(kw) - 1) + 1;
    oh      = (int'(height) + 2 * int'(pad_top) - reach_h) / int'(stride) + 1;
    ow      = (int'(width) + 2 * int'(pad_left) - reach_w) / int'(stride) + 1;
    if (oh < 1) oh = 1;
    if (ow < 1) ow = 1;
    if (oh * ow > 4096) oh = 4096 / ow;
    desc             = '0;
    desc.opcode      = OP_CONV;
    desc.in_fmt      = 2'(in_fmt);
    desc.out_fmt     = 2'(out_fmt);
    desc.nan_policy  = 1'($urandom);
    desc.m           = 13'(oh * ow);
    desc.n           = 13'(n);
    desc.w2.conv.ch  = 13'(ch);
    desc.w2.conv.ow  = 13'(ow);
    desc.height      = 13'(height);
    desc.width       = 13'(width);
    desc.kh          = 3'(kh);
    desc.kw          = 3'(kw);
    desc.conv_stride = 3'(stride);
    desc.dilation    = 3'(dilation);
    desc.pad_top     = 3'(pad_top);
    desc.pad_left    = 3'(pad_left);
    desc.a_stride    = 12'(pad_stride(a_row_beats(desc)));
    desc.b_stride    = 12'(pad_stride(b_row_beats(desc)));
    desc.c_stride    = 12'(pad_stride(c_row_beats(desc)));
    desc.a_base      = 16'(alloc(a_end(desc)));
    desc.b_base      = 16'(alloc(b_end(desc)));
    desc.c_base      = 16'(alloc(c_end(desc)));
    desc.p_base      = 16'(alloc(p_beats(desc)));
    fill_matrix(desc.a_base, a_rows(desc), desc.a_stride, ch, elem_for(in_fmt));
    fill_matrix(desc.b_base, k_total(desc), desc.b_stride, ceil_div(longint'(n) * b_bits(in_fmt), 8
                ), elem_for(in_fmt));
    poke_random(desc.c_base, c_end(desc) - desc.c_base);
    fill_params(desc);
    return desc;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tests_basic.svh"
  `include "tests_gemm.svh"
  `include "tests_conv.svh"
  `include "tests_validation.svh"
  `include "tests_faults.svh"
  `include "tests_abort.svh"
  `include "tests_util.svh"
  `include "tests_numeric.svh"
  `include "tests_errors.svh"
  `include "tests_cover.svh"
  `include "tests_spec_ctl.svh"
  `include "tests_gls.svh"
  `include "tests_spec_data.svh"
  `include "tests_sweep.svh"

  task automatic run_test(input string name);
    case (name)
      "regs": test_regs();
      "doorbell": test_doorbell();
      "coincident": test_coincident();
      "gemm_single": test_gemm_single();
      "gemm_multi": test_gemm_multi();
      "gemm_edge": test_gemm_edge();
      "gemm_k1_m33": test_gemm_k1_m33();
      "gemm_maxacc": test_gemm_maxacc();
      "gemm_b2b": test_gemm_b2b();
      "gemm_stall": test_gemm_stall();
      "gemm_rand": test_gemm_rand();
      "gemm_formats": test_gemm_formats();
      "param_wide": test_param_wide();
      "conv_rand": test_conv_rand();
      "conv_kernels": test_conv_kernels();
      "conv_channels": test_conv_channels();
      "conv_strides": test_conv_strides();
      "conv_padding": test_conv_padding();
      "conv_shapes": test_conv_shapes();
      "conv_int4": test_conv_int4();
      "conv_fp8": test_conv_fp8();
      "conv_validation": test_conv_validation();
      "conv_region_end": test_conv_region_end();
      "conv_read_error": test_conv_read_error();
      "conv_sweep": test_conv_sweep();
      "inplace": test_inplace();
      "region_edges": test_region_edges();
      "region_long_k": test_region_long_k();
      "validation": test_validation();
      "desc_budget": test_desc_budget();
      "read_errors": test_read_errors();
      "param_edge": test_param_edge();
      "nan_rows": test_nan_rows();
      "reset_traffic": test_reset_traffic();
      "prefetch_pause": test_prefetch_pause();
      "abort_stalled": test_abort_stalled();
      "abort_enable": test_abort_enable();
      "abort_sweep": test_abort_sweep();
      "fp8_rand": test_fp8_rand();
      "fp8_formats": test_fp8_formats();
      "fp8_nan_rows": test_fp8_nan_rows();
      "fp32_wide": test_fp32_wide();
      "float_round": test_float_round();
      "int4_extremes": test_int4_extremes();
      "fp8_maxacc": test_fp8_maxacc();
      "util": test_util(0);
      "util_stall": test_util(20);
      "err_precedence": test_err_precedence();
      "err_read_faults": test_err_read_faults();
      "err_abort_points": test_err_abort_points();
      "err_abort_retire": test_err_abort_retire();
      "err_doorbells": test_err_doorbells();
      "err_reset_points": test_err_reset_points();
      "err_coincident": test_err_coincident();
      "err_enable_retire": test_err_enable_retire();
      "err_counters": test_err_counters();
      "cover_formats": test_cover_formats();
      "cover_edges": test_cover_edges();
      "cover_nan": test_cover_nan();
      "cover_conv": test_cover_conv();
      "cover_read_errors": test_cover_read_errors();
      "cover_abort": test_cover_abort();
      "cover_counters": test_cover_counters();
      "cover_doorbells": test_cover_doorbells();
      "cover_prefetch_hold": test_cover_prefetch_hold();
      "spec_axil_access": test_spec_axil_access();
      "spec_read_update": test_spec_read_update();
      "spec_enable_abort_done": test_spec_enable_abort_done();
      "spec_abort_counts": test_spec_abort_counts();
      "spec_malformed_prefetch": test_spec_malformed_prefetch();
      "spec_slot_rewrite": test_spec_slot_rewrite();
      "spec_stray_response": test_spec_stray_response();
      "spec_stray_abort": test_spec_stray_abort();
      "spec_head_wrap": test_spec_head_wrap();
      "gls_gemm": test_gls_gemm();
      "rd_extra_rsp": test_rd_extra_rsp();
      "chain_reads": test_chain_reads();
      "write_order": test_write_order();
      "overlap_inputs": test_overlap_inputs();
      "poison_counts": test_poison_counts();
      "sweep_long": test_sweep_long();
      "sweep_conv_wide": test_sweep_conv_wide();
      "sweep_read_faults": test_sweep_read_faults();
      "sweep_abort_drain": test_sweep_abort_drain();
      "sweep_reset_random": test_sweep_reset_random();
      "sweep_enable_toggle": test_sweep_enable_toggle();
      "sweep_axil_backpressure": test_sweep_axil_backpressure();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // Final checks
  // ==========================================================================
  // Compares the results of every command retired so far with the golden image
  function automatic void compare_results();
    int mismatches;
    for (int i = 0; i < compare_lo.size(); i++) begin
      mismatches = cmx_model_compare(compare_lo[i], compare_hi[i]);
      if (mismatches != 0)
        fail($sformatf(
             "%0d result bytes differ in [0x%04x, 0x%04x)", mismatches, compare_lo[i], compare_hi[i]
             ));
    end
    compare_lo.delete();
    compare_hi.delete();
  endfunction

  task automatic finish_test();
    logic  [31:0] value;
    string        outcome;

    wait_retired();
    test_done = 1;
    compare_results();
    reg_read(RegCntCommands, value);
    if (value != retired) fail($sformatf("CNT_COMMANDS is %0d, %0d retired", value, retired));
    reg_read(RegCntErrors, value);
    if (value != retired_errors)
      fail($sformatf("CNT_ERRORS is %0d, %0d retired with an error", value, retired_errors));
    if (trace_path != "") begin
      cmx_trace_close();
      write_declaration();
    end

    outcome = $sformatf("%s dim=%0d seed=%0d", test_name, Dim, seed);
    if (error_count == 0)
      $display("PASS %s commands=%0d cycles=%0d%s", outcome, retired, vif.cycle, result_note);
    else $display("FAIL %s: %0d errors", outcome, error_count);
    $finish;
  endtask

  // ==========================================================================
  // Construction and main sequence
  // ==========================================================================
  function new(virtual tb_cmx_if vif);
    this.vif          = vif;
    vif.rst_n         = 1'b1;
    vif.aw_valid      = 1'b0;
    vif.w_valid       = 1'b0;
    vif.b_ready       = 1'b0;
    vif.ar_valid      = 1'b0;
    vif.r_ready       = 1'b0;
    vif.aw_addr       = '0;
    vif.ar_addr       = '0;
    vif.w_data        = '0;
    vif.w_strb        = '0;
    vif.hold_a        = 1'b0;
    vif.hold_b        = 1'b0;
    vif.hold_wr       = 1'b0;
    vif.stray_a       = 1'b0;
    vif.stray_b       = 1'b0;
    vif.write_limit   = '1;
    vif.deposit_valid = 1'b0;
    vif.stall_a_pct   = 0;
    vif.stall_b_pct   = 0;
    vif.wr_stall_pct  = 0;
    axil_gap_max      = 3;
    wr_ticket_next    = 0;
    wr_ticket_serving = 0;
    rd_ticket_next    = 0;
    rd_ticket_serving = 0;
    error_count       = 0;
    result_note       = "";
    test_done         = 0;
    tracker_on        = 0;
    head_seen         = 0;
    head_last_same    = 0;
    sw_tail           = 0;
    staged_tail       = 0;
    ring_base         = 0;
    abort_quiet       = 0;
    ring_only         = 0;
    abort_allowed     = 0;
    retired           = 0;
    retired_errors    = 0;
    entries_open      = 0;
    checked_declared  = 0;
    declared_int      = 0;
    declared_fp8      = 0;
    staged_int        = 0;
    staged_fp8        = 0;
    reset_epoch       = 0;
    last_write_cycle  = 0;
    write_logging     = 0;
    for (int slot = 0; slot < int'(RingSlots); slot++) begin
      exec_done[slot]     = 0;
      entry_pending[slot] = 0;
      intent_code[slot]   = -1;
      exp_code[slot]      = 0;
      region_lo[slot]     = 0;
      region_hi[slot]     = 0;
      desc_reads[slot]    = 0;
    end

    axil_ready_gap_max = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "gemm_single";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", vif.rd_latency)) vif.rd_latency = 4;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    if (!$value$plusargs("trace=%s", trace_path)) trace_path = "";
  endfunction

  task automatic run();
    // A falling edge at the start resets the design from any initial state
    #0.1 vif.rst_n = 1'b0;
    cmx_spad_reset(int'(Dim));
    if (trace_path != "") cmx_trace_open(trace_path);
    alloc_range(16'h0040, 16'hFFC0);

    repeat (8) @(posedge vif.clk);
    #0.6 vif.rst_n = 1'b1;
    @(posedge vif.clk);
    @(posedge vif.clk);
    fork
      tracker();
    join_none
    tracker_on = 1;

    run_test(test_name);
    finish_test();
  endtask

endclass
