// ============================================================================
// tb_coverage.sv : functional cover points of the test plan
// ============================================================================
module tb_coverage
  import cmx_pkg::*;
#(
    parameter int unsigned Dim = 8
) (
          tb_cmx_if                         ifc,
    input cmx_axil_req_t                    axil_req,
    input logic                             rd_a_rsp_valid,
    input cmx_rd_rsp_t                      rd_a_rsp,
    input logic                             rd_b_rsp_valid,
    input cmx_rd_rsp_t                      rd_b_rsp,
    // Internal nets of cmx_top, connected by hierarchical name in tb_top,
    // for the sequencer state at an abort and the tile of a read error
    input logic                             seq_busy,
    input logic                             seq_idle,
    input logic                             seq_aborting,
    input logic                             status_wr,
    input logic                             retire,
    input logic                             enable,
    input logic          [            15:0] ring_base,
    input logic          [RingIdxWidth-1:0] ring_head,
    input logic          [RingIdxWidth-1:0] ring_tail,
    input cmx_desc_t                        cmd,
    input logic                             cmd_start
);

  localparam int unsigned Slots = 64;
  localparam int unsigned NumCounters = 8;
  localparam logic [31:0] CounterMax = 32'hFFFF_FFFF;

  logic clk;
  assign clk = ifc.clk;

  // ==========================================================================
  // Sampled values
  // ==========================================================================
  // commands, from the descriptor read of a slot and its status entry
  logic [3:0] opcode;
  logic [1:0] in_fmt;
  logic [1:0] out_fmt;
  logic [7:0] code;
  logic       nan_policy;
  logic       nan_seen;
  logic       subnormal_seen;
  logic       m_edge;
  logic       n_edge;
  logic [1:0] k_kind;
  logic       k1_m33;
  logic       n_odd;
  logic [2:0] kernel_h;
  logic [2:0] kernel_w;
  logic [2:0] conv_stride;
  logic [2:0] dilation;
  logic [2:0] pad_top;
  logic [2:0] pad_left;

  // read errors
  logic       error_port_b;
  logic [1:0] error_position;
  logic       error_last_tile;
  logic       error_descriptor;
  logic       error_param;

  // aborts
  logic [2:0] abort_state;
  logic       abort_stall_a;
  logic       abort_stall_b;
  logic       abort_stall_wr;

  // doorbells, write stalls and counters
  logic [3:0] doorbell_case;
  logic [1:0] write_stall;
  logic [2:0] counter_index;

  localparam logic [1:0] KOne = 2'd0;
  localparam logic [1:0] KPartial = 2'd1;
  localparam logic [1:0] KFull = 2'd2;

  localparam logic [1:0] PosFirst = 2'd0;
  localparam logic [1:0] PosMiddle = 2'd1;
  localparam logic [1:0] PosLast = 2'd2;

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateFetch = 3'd1;
  localparam logic [2:0] StateValidation = 3'd2;
  localparam logic [2:0] StateRun = 3'd3;
  localparam logic [2:0] StateDrain = 3'd4;
  localparam logic [2:0] StateRetirement = 3'd5;

  localparam logic [3:0] DbTailTaken = 4'd0;
  localparam logic [3:0] DbTailOverflow = 4'd1;
  localparam logic [3:0] DbTailBackwards = 4'd2;
  localparam logic [3:0] DbHeadTaken = 4'd3;
  localparam logic [3:0] DbHeadEnabled = 4'd4;
  localparam logic [3:0] DbHeadBusy = 4'd5;
  localparam logic [3:0] DbHeadPastTail = 4'd6;
  localparam logic [3:0] DbBaseTaken = 4'd7;
  localparam logic [3:0] DbBaseEnabled = 4'd8;
  localparam logic [3:0] DbBaseBusy = 4'd9;

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  covergroup cg_format;
    cp_opcode: coverpoint opcode {bins gemm = {OP_GEMM}; bins conv = {OP_CONV};}
    cp_in: coverpoint in_fmt {
      bins int8 = {IN_I8_I8}; bins int4 = {IN_I8_I4}; bins e4m3 = {IN_E4_E4};
    }
    cp_out: coverpoint out_fmt {
      bins int8 = {OUT_I8}; bins e4m3 = {OUT_E4M3}; bins bf16 = {OUT_BF16}; bins fp32 = {OUT_FP32};
    }
    opcode_in_out: cross cp_opcode, cp_in, cp_out;
  endgroup

  covergroup cg_code;
    cp_code: coverpoint code {
      bins ok = {ST_OK};
      bins read_error = {ST_READ_ERROR};
      bins desc_read_error = {ST_DESC_READ_ERROR};
      bins aborted = {ST_ABORTED};
      bins bad_opcode = {ST_BAD_OPCODE};
      bins bad_format = {ST_BAD_FORMAT};
      bins bad_reserved = {ST_BAD_RESERVED};
      bins bad_dim = {ST_BAD_DIM};
      bins bad_region = {ST_BAD_REGION};
      bins bad_overlap = {ST_BAD_OVERLAP};
    }
  endgroup

  covergroup cg_nan;
    cp_policy: coverpoint nan_policy {bins propagate = {NAN_PROPAGATE}; bins zero = {NAN_ZERO};}
    cp_nan: coverpoint nan_seen {bins none = {1'b0}; bins some = {1'b1};}
    cp_subnormal: coverpoint subnormal_seen {bins none = {1'b0}; bins some = {1'b1};}
    policy_nan_subnormal: cross cp_policy, cp_nan, cp_subnormal;
  endgroup

  covergroup cg_edge;
    cp_m: coverpoint m_edge {bins full = {1'b0}; bins partial = {1'b1};}
    cp_n: coverpoint n_edge {bins full = {1'b0}; bins partial = {1'b1};}
    cp_k: coverpoint k_kind {bins one = {KOne}; bins partial = {KPartial}; bins full = {KFull};}
    cp_k1_m33: coverpoint k1_m33 {bins hit = {1'b1};}
    m_n_k: cross cp_m, cp_n, cp_k;
  endgroup

  covergroup cg_int4;
    cp_n_parity: coverpoint n_odd {bins even = {1'b0}; bins odd = {1'b1};}
  endgroup

  covergroup cg_conv;
    cp_kernel_h: coverpoint kernel_h {
      bins k1 = {1};
      bins k2 = {2};
      bins k3 = {3};
      bins k4 = {4};
      bins k5 = {5};
      bins k6 = {6};
      bins k7 = {7};
    }
    cp_kernel_w: coverpoint kernel_w {
      bins k1 = {1};
      bins k2 = {2};
      bins k3 = {3};
      bins k4 = {4};
      bins k5 = {5};
      bins k6 = {6};
      bins k7 = {7};
    }
    cp_stride: coverpoint conv_stride {bins s1 = {1}; bins s2 = {2}; bins s3 = {3}; bins s4 = {4};}
    cp_dilation: coverpoint dilation {bins d1 = {1}; bins d2 = {2}; bins d3 = {3}; bins d4 = {4};}
    cp_pad_top: coverpoint pad_top {
      bins p0 = {0};
      bins p1 = {1};
      bins p2 = {2};
      bins p3 = {3};
      bins p4 = {4};
      bins p5 = {5};
      bins p6 = {6};
      bins p7 = {7};
    }
    cp_pad_left: coverpoint pad_left {
      bins p0 = {0};
      bins p1 = {1};
      bins p2 = {2};
      bins p3 = {3};
      bins p4 = {4};
      bins p5 = {5};
      bins p6 = {6};
      bins p7 = {7};
    }
  endgroup

  covergroup cg_read_error;
    cp_port: coverpoint error_port_b {bins a = {1'b0}; bins b = {1'b1};}
    cp_position: coverpoint error_position {
      bins first = {PosFirst}; bins middle = {PosMiddle}; bins last = {PosLast};
    }
    cp_tile: coverpoint error_last_tile {bins other = {1'b0}; bins last = {1'b1};}
    port_position_tile: cross cp_port, cp_position, cp_tile;
  endgroup

  covergroup cg_other_error;
    cp_descriptor: coverpoint error_descriptor {bins hit = {1'b1};}
    cp_param: coverpoint error_param {bins hit = {1'b1};}
  endgroup

  covergroup cg_abort;
    cp_state: coverpoint abort_state {
      bins idle = {StateIdle};
      bins fetch = {StateFetch};
      bins validation = {StateValidation};
      bins run = {StateRun};
      bins drain = {StateDrain};
      bins retirement = {StateRetirement};
    }
    cp_stall_a: coverpoint abort_stall_a {bins stalled = {1'b1};}
    cp_stall_b: coverpoint abort_stall_b {bins stalled = {1'b1};}
    cp_stall_wr: coverpoint abort_stall_wr {bins stalled = {1'b1};}
  endgroup

  covergroup cg_doorbell;
    cp_case: coverpoint doorbell_case {
      bins tail_taken = {DbTailTaken};
      bins tail_overflow = {DbTailOverflow};
      bins tail_backwards = {DbTailBackwards};
      bins head_taken = {DbHeadTaken};
      bins head_enabled = {DbHeadEnabled};
      bins head_busy = {DbHeadBusy};
      bins head_past_tail = {DbHeadPastTail};
      bins base_taken = {DbBaseTaken};
      bins base_enabled = {DbBaseEnabled};
      bins base_busy = {DbBaseBusy};
    }
  endgroup

  covergroup cg_write_stall;
    cp_cycles: coverpoint write_stall {bins one = {2'd1}; bins short = {2'd2}; bins long = {2'd3};}
  endgroup

  covergroup cg_counter;
    cp_saturated: coverpoint counter_index {
      bins commands = {3'd0};
      bins errors = {3'd1};
      bins nans = {3'd2};
      bins subnormals = {3'd3};
      bins saturations = {3'd4};
      bins suppressed = {3'd5};
      bins busy_cycles = {3'd6};
      bins wavefronts = {3'd7};
    }
  endgroup

  cg_format      format_cg = new;
  cg_code        code_cg = new;
  cg_nan         nan_cg = new;
  cg_edge        edge_cg = new;
  cg_int4        int4_cg = new;
  cg_conv        conv_cg = new;
  cg_read_error  read_error_cg = new;
  cg_other_error other_error_cg = new;
  cg_abort       abort_cg = new;
  cg_doorbell    doorbell_cg = new;
  cg_write_stall write_stall_cg = new;
  cg_counter     counter_cg = new;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic bit in_ring(input logic [15:0] addr);
    return addr >= ring_base && 32'(addr) < 32'(ring_base) + Slots;
  endfunction

  function automatic bit data_code(input logic [7:0] value);
    return value == ST_OK || value == ST_READ_ERROR;
  endfunction

  function automatic int unsigned ceil_div(input int unsigned value, input int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // ==========================================================================
  // Descriptors and status entries
  // ==========================================================================
  cmx_desc_t        slot_desc [Slots];
  bit               slot_known[Slots];
  logic      [31:0] slot_word [Slots] [3];
  logic      [15:0] queue_a   [    $];
  logic      [15:0] queue_b   [    $];
  logic      [11:0] read_addr;
  bit               read_open;

  function automatic void sample_command(input int slot);
    cmx_desc_t desc;
    desc = slot_desc[slot];
    code = slot_word[slot][0][7:0];
    code_cg.sample();
    if (!slot_known[slot] || !data_code(code)) return;

    opcode  = desc.opcode;
    in_fmt  = desc.in_fmt;
    out_fmt = desc.out_fmt;
    format_cg.sample();

    if (desc.opcode == OP_GEMM) begin
      m_edge = (desc.m % Dim) != 0;
      n_edge = (desc.n % Dim) != 0;
      if (desc.w2.gemm.k == 1) k_kind = KOne;
      else if (desc.w2.gemm.k % 32 != 0) k_kind = KPartial;
      else k_kind = KFull;
      k1_m33 = desc.w2.gemm.k == 1 && desc.m == 33;
      edge_cg.sample();
    end

    if (desc.in_fmt == IN_I8_I4) begin
      n_odd = desc.n[0];
      int4_cg.sample();
    end

    if (desc.opcode == OP_CONV) begin
      kernel_h    = desc.kh;
      kernel_w    = desc.kw;
      conv_stride = desc.conv_stride;
      dilation    = desc.dilation;
      pad_top     = desc.pad_top;
      pad_left    = desc.pad_left;
      conv_cg.sample();
    end
  endfunction

  function automatic void sample_counts(input int slot, input logic [31:0] subnormals);
    cmx_desc_t desc;
    desc = slot_desc[slot];
    if (!slot_known[slot] || desc.in_fmt != IN_E4_E4 || !data_code(slot_word[slot][0][7:0])) return;
    nan_policy     = desc.nan_policy;
    nan_seen       = slot_word[slot][1] != 0;
    subnormal_seen = subnormals != 0;
    nan_cg.sample();
  endfunction

  // ==========================================================================
  // Read position within a GEMM tile
  // ==========================================================================
  // Operand reads of a command follow the tile loop: n tiles outer, m tiles
  // inner, then A chunks and rows, and for B the parameter beats of a first
  // m tile ahead of its K rows.
  int unsigned a_count;
  int unsigned b_count;

  function automatic void position_a(input int unsigned index, output logic [1:0] position,
                                     output logic last_tile);
    int unsigned chunks;
    int unsigned per_column;
    int unsigned n_tile;
    int unsigned m_tile;
    int unsigned offset;
    int unsigned rows;
    chunks     = ceil_div(cmd.w2.gemm.k, 32);
    per_column = int'(cmd.m) * chunks;
    n_tile     = index / per_column;
    m_tile     = (index % per_column) / (Dim * chunks);
    offset     = (index % per_column) % (Dim * chunks);
    rows       = (int'(cmd.m) - m_tile * Dim < Dim) ? int'(cmd.m) - m_tile * Dim : Dim;
    if (offset == rows * chunks - 1) position = PosLast;
    else if (offset == 0) position = PosFirst;
    else position = PosMiddle;
    last_tile = n_tile == ceil_div(cmd.n, Dim) - 1 && m_tile == ceil_div(cmd.m, Dim) - 1;
  endfunction

  function automatic void position_b(input int unsigned index, output logic [1:0] position,
                                     output logic last_tile, output logic param);
    int unsigned k;
    int unsigned m_tiles;
    int unsigned n_tiles;
    int unsigned cols;
    int unsigned params;
    int unsigned column_reads;
    int unsigned offset;
    int unsigned m_tile;
    k         = cmd.w2.gemm.k;
    m_tiles   = ceil_div(cmd.m, Dim);
    n_tiles   = ceil_div(cmd.n, Dim);
    position  = PosMiddle;
    last_tile = 0;
    param     = 0;
    offset    = index;
    for (int unsigned n_tile = 0; n_tile < n_tiles; n_tile++) begin
      cols = (int'(cmd.n) - n_tile * Dim < Dim) ? int'(cmd.n) - n_tile * Dim : Dim;
      params = ceil_div(cols, 4);
      column_reads = params + m_tiles * k;
      if (offset < column_reads) begin
        if (offset < params) begin
          param = 1;
          return;
        end
        offset = offset - params;
        m_tile = offset / k;
        offset = offset % k;
        if (offset == k - 1) position = PosLast;
        else if (offset == 0) position = PosFirst;
        last_tile = n_tile == n_tiles - 1 && m_tile == m_tiles - 1;
        return;
      end
      offset = offset - column_reads;
    end
  endfunction

  // ==========================================================================
  // Sequencer state at an abort
  // ==========================================================================
  // A command counts as started once it presents an operand read or a write,
  // and as retiring from its status write to the head advance.
  bit                 started;
  bit                 retiring;
  int unsigned        desc_open;
  int unsigned        stall_cycles;
  logic        [31:0] last_read    [NumCounters];
  bit                 retired_since[NumCounters];

  function automatic logic [2:0] sequencer_state();
    if (status_wr || retire || retiring) return StateRetirement;
    if (!seq_busy) return StateIdle;
    if (started) return ifc.wr_req_valid ? StateDrain : StateRun;
    if ((ifc.rd_a_req_valid && in_ring(ifc.rd_a_req.addr)) || desc_open != 0) return StateFetch;
    return StateValidation;
  endfunction

  // A register write takes effect at the edge at which aw_ready rises, so it
  // meets the state of the cycle before the one in which aw_ready is seen.
  typedef struct {
    logic [2:0] state;
    logic       stall_a;
    logic       stall_b;
    logic       stall_wr;
    logic       aborting;
    logic       enable;
    logic       idle;
    logic [6:0] head;
    logic [6:0] tail;
  } snapshot_t;

  snapshot_t prior;

  function automatic logic [3:0] doorbell_of(input logic [11:0] addr, input logic [6:0] value);
    logic [6:0] queued;
    logic [6:0] move;
    queued = prior.tail - prior.head;
    move   = value - prior.head;
    if (addr == RegRingTail) begin
      if (move > 7'(Slots)) return DbTailOverflow;
      if (move < queued) return DbTailBackwards;
      return DbTailTaken;
    end
    if (addr == RegRingHead) begin
      if (prior.enable) return DbHeadEnabled;
      if (!prior.idle) return DbHeadBusy;
      if (move > queued) return DbHeadPastTail;
      return DbHeadTaken;
    end
    if (prior.enable) return DbBaseEnabled;
    if (!prior.idle) return DbBaseBusy;
    return DbBaseTaken;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    logic [15:0] addr;
    logic [ 1:0] position;
    logic        last_tile;
    logic        param;
    int          slot;
    int          word;

    if (ifc.in_reset) begin
      queue_a.delete();
      queue_b.delete();
      read_open    = 0;
      started      = 0;
      retiring     = 0;
      desc_open    = 0;
      stall_cycles = 0;
      a_count      = 0;
      b_count      = 0;
      for (int i = 0; i < NumCounters; i++) begin
        last_read[i]     = '0;
        retired_since[i] = 0;
      end
    end else begin
      // aborts and doorbells, in the cycle the write is taken
      if (axil_req.aw_valid && ifc.axil_rsp.aw_ready) begin
        if (axil_req.aw_addr == RegCtrl && axil_req.w_data[CtrlAbortBit] && !prior.aborting) begin
          abort_state    = prior.state;
          abort_stall_a  = prior.stall_a;
          abort_stall_b  = prior.stall_b;
          abort_stall_wr = prior.stall_wr;
          abort_cg.sample();
        end
        if (axil_req.aw_addr == RegRingTail || axil_req.aw_addr == RegRingHead ||
            axil_req.aw_addr == RegRingBase) begin
          doorbell_case = doorbell_of(axil_req.aw_addr, axil_req.w_data[6:0]);
          doorbell_cg.sample();
        end
      end

      // register reads, paired with their R beat
      if (axil_req.ar_valid && ifc.axil_rsp.ar_ready) begin
        read_addr = axil_req.ar_addr;
        read_open = 1;
      end
      if (read_open && ifc.axil_rsp.r_valid && axil_req.r_ready) begin
        read_open = 0;
        if (read_addr >= RegStatusTable && ifc.axil_rsp.r_resp == AxiRespOkay) begin
          slot = int'(read_addr - RegStatusTable) / 16;
          word = int'(read_addr[3:2]);
          if (word < 3) slot_word[slot][word] = ifc.axil_rsp.r_data;
          if (word == 0) sample_command(slot);
          if (word == 3) sample_counts(slot, slot_word[slot][2]);
        end
        if (read_addr >= RegCntCommands && read_addr <= RegCntWavefronts) begin
          counter_index = 3'((read_addr - RegCntCommands) / 4);
          if (ifc.axil_rsp.r_data == CounterMax && last_read[counter_index] == CounterMax &&
              retired_since[counter_index])
            counter_cg.sample();
          last_read[counter_index]     = ifc.axil_rsp.r_data;
          retired_since[counter_index] = 0;
        end
      end
      if (retire) for (int i = 0; i < NumCounters; i++) retired_since[i] = 1;

      // read responses, then requests, in order per port. A read accepted in
      // this cycle cannot be answered in it, so a response seen with the queue
      // empty is one that the engine ignores.
      if (cmd_start) begin
        a_count = 0;
        b_count = 0;
      end

      if (rd_a_rsp_valid && queue_a.size() != 0) begin
        addr = queue_a.pop_front();
        if (in_ring(addr)) begin
          if (desc_open != 0) desc_open--;
          slot = int'(addr - ring_base);
          if (rd_a_rsp.err) begin
            error_descriptor = 1'b1;
            error_param      = 1'b0;
            other_error_cg.sample();
            slot_known[slot] = 0;
          end else begin
            slot_desc[slot]  = cmx_desc_t'(rd_a_rsp.data);
            slot_known[slot] = 1;
          end
        end else begin
          if (rd_a_rsp.err && cmd.opcode == OP_GEMM) begin
            position_a(a_count, position, last_tile);
            error_port_b    = 1'b0;
            error_position  = position;
            error_last_tile = last_tile;
            read_error_cg.sample();
          end
          a_count++;
        end
      end

      if (rd_b_rsp_valid && queue_b.size() != 0) begin
        void'(queue_b.pop_front());
        if (rd_b_rsp.err && cmd.opcode == OP_GEMM) begin
          position_b(b_count, position, last_tile, param);
          if (param) begin
            error_descriptor = 1'b0;
            error_param      = 1'b1;
            other_error_cg.sample();
          end else begin
            error_port_b    = 1'b1;
            error_position  = position;
            error_last_tile = last_tile;
            read_error_cg.sample();
          end
        end
        b_count++;
      end

      if (ifc.rd_a_req_valid && ifc.rd_a_req_ready) begin
        queue_a.push_back(ifc.rd_a_req.addr);
        if (in_ring(ifc.rd_a_req.addr)) desc_open++;
      end
      if (ifc.rd_b_req_valid && ifc.rd_b_req_ready) queue_b.push_back(ifc.rd_b_req.addr);

      // started and retiring flags for the abort state
      if (!seq_busy || retire) started = 0;
      else if (ifc.rd_b_req_valid || ifc.wr_req_valid || (ifc.rd_a_req_valid && !in_ring(
              ifc.rd_a_req.addr
          )))
        started = 1;
      if (status_wr) retiring = 1;
      if (retire) retiring = 0;

      prior.state    = sequencer_state();
      prior.stall_a  = ifc.rd_a_req_valid && !ifc.rd_a_req_ready;
      prior.stall_b  = ifc.rd_b_req_valid && !ifc.rd_b_req_ready;
      prior.stall_wr = ifc.wr_req_valid && !ifc.wr_req_ready;
      prior.aborting = seq_aborting;
      prior.enable   = enable;
      prior.idle     = seq_idle;
      prior.head     = ring_head;
      prior.tail     = ring_tail;

      // write backpressure while a command drains
      if (ifc.wr_req_valid && !ifc.wr_req_ready) begin
        stall_cycles++;
      end else if (stall_cycles != 0) begin
        write_stall = (stall_cycles >= 8) ? 2'd3 : (stall_cycles >= 2) ? 2'd2 : 2'd1;
        write_stall_cg.sample();
        stall_cycles = 0;
      end
    end
  end

  // ==========================================================================
  // Counter deposits
  // ==========================================================================
  // A counter cannot reach 2^32 - 1 from events in simulation time. A test
  // asks for a deposit through ifc.deposit_valid while the engine is idle, and
  // the value is forced for one cycle and then released to the counter logic.
  always @(negedge clk) begin
    if (ifc.deposit_valid === 1'b1) begin
      case (ifc.deposit_index)
        0: force tb_top.dut.u_csr.counter_q[0] = ifc.deposit_value;
        1: force tb_top.dut.u_csr.counter_q[1] = ifc.deposit_value;
        2: force tb_top.dut.u_csr.counter_q[2] = ifc.deposit_value;
        3: force tb_top.dut.u_csr.counter_q[3] = ifc.deposit_value;
        4: force tb_top.dut.u_csr.counter_q[4] = ifc.deposit_value;
        5: force tb_top.dut.u_csr.counter_q[5] = ifc.deposit_value;
        6: force tb_top.dut.u_csr.counter_q[6] = ifc.deposit_value;
        7: force tb_top.dut.u_csr.counter_q[7] = ifc.deposit_value;
        default: ;
      endcase
      @(negedge clk);
      case (ifc.deposit_index)
        0: release tb_top.dut.u_csr.counter_q[0];
        1: release tb_top.dut.u_csr.counter_q[1];
        2: release tb_top.dut.u_csr.counter_q[2];
        3: release tb_top.dut.u_csr.counter_q[3];
        4: release tb_top.dut.u_csr.counter_q[4];
        5: release tb_top.dut.u_csr.counter_q[5];
        6: release tb_top.dut.u_csr.counter_q[6];
        7: release tb_top.dut.u_csr.counter_q[7];
        default: ;
      endcase
    end
  end

endmodule
