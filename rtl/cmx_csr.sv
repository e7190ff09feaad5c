// ============================================================================
// cmx_csr.sv : AXI4-Lite registers, counters and status table
// ============================================================================
module cmx_csr
  import cmx_pkg::*;
#(
    parameter cmx_cfg_t Cfg = CmxCfgDefault,
    parameter logic [31:0] IdValue = CmxIdValue,
    parameter logic [31:0] ConfigValue = {
      8'(Cfg.acc_width), 8'(Cfg.rd_outstanding), 8'(Cfg.ring_entries), 8'(Cfg.dim)
    },
    parameter type axil_req_t = cmx_axil_req_t,
    parameter type axil_rsp_t = cmx_axil_rsp_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  axil_req_t                                        axil_req,
    output axil_rsp_t                                        axil_rsp,
    output logic                                             irq,
    output logic                                             enable,
    // abort is the name the top level uses for this signal
    // verilator lint_off SYMRSVDWORD
    output logic                                             abort,
    // verilator lint_on SYMRSVDWORD
    output logic              [                        15:0] ring_base,
    output logic              [            RingIdxWidth-1:0] ring_tail,
    output logic                                             head_wr,
    output logic              [            RingIdxWidth-1:0] head_wr_value,
    input  logic              [            RingIdxWidth-1:0] ring_head,
    input  logic                                             seq_idle,
    input  logic                                             seq_busy,
    input  logic                                             seq_aborting,
    input  logic                                             status_wr,
    input  logic              [$clog2(Cfg.ring_entries)-1:0] status_wr_slot,
    input  cmx_status_entry_t                                status_wr_entry,
    input  logic                                             retire,
    input  logic                                             retire_irq,
    input  logic                                             retire_error,
    input  logic                                             abort_done,
    input  logic                                             count_event
);

  localparam int unsigned SlotWidth = $clog2(Cfg.ring_entries);
  localparam int unsigned WordAddrWidth = AxilAddrWidth - 2;
  localparam int unsigned NumCounters = 8;
  localparam logic [RingIdxWidth-1:0] RingCapacity = RingIdxWidth'(Cfg.ring_entries);
  localparam logic [AxilAddrWidth-1:0] TableBytes = AxilAddrWidth'(16 * Cfg.ring_entries);

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [31:0] word_t;

  typedef enum logic [2:0] {
    CNT_COMMANDS    = 3'd0,
    CNT_ERRORS      = 3'd1,
    CNT_NANS        = 3'd2,
    CNT_SUBNORMALS  = 3'd3,
    CNT_SATURATIONS = 3'd4,
    CNT_SUPPRESSED  = 3'd5,
    CNT_BUSY_CYCLES = 3'd6,
    CNT_EVENTS      = 3'd7
  } counter_e;

  function automatic word_addr_t word_of(input logic [AxilAddrWidth-1:0] byte_addr);
    return word_addr_t'(byte_addr >> 2);
  endfunction

  function automatic logic is_table(input word_addr_t addr);
    return addr >= word_of(RegStatusTable) && addr < word_of(RegStatusTable + TableBytes);
  endfunction

  function automatic logic is_mapped(input word_addr_t addr);
    if (is_table(addr)) return 1'b1;
    unique case (addr)
      word_of(
          RegId
      ), word_of(
          RegConfig
      ), word_of(
          RegCtrl
      ), word_of(
          RegStatus
      ), word_of(
          RegRingBase
      ), word_of(
          RegRingHead
      ), word_of(
          RegRingTail
      ), word_of(
          RegIntStatus
      ), word_of(
          RegIntEnable
      ):
      return 1'b1;
      default: return addr >= word_of(RegCntCommands) && addr <= word_of(RegCntWavefronts);
    endcase
  endfunction

  // ==========================================================================
  // Register state
  // ==========================================================================
  logic                          enable_q;
  logic                          abort_q;
  logic                          abort_block_q;
  logic       [            15:6] ring_base_q;
  logic       [RingIdxWidth-1:0] ring_tail_q;
  logic                          head_wr_q;
  logic       [RingIdxWidth-1:0] head_wr_value_q;
  logic       [RingIdxWidth-1:0] head_view;
  logic       [   IntCauses-1:0] int_status_q;
  logic       [   IntCauses-1:0] int_enable_q;
  logic                          irq_q;
  word_t                         counter_q       [NumCounters];

  // ==========================================================================
  // AXI4-Lite write channel
  // ==========================================================================
  // The write is decoded in the cycle both AW and W are first seen, and its
  // effect is visible from the cycle aw_ready and w_ready are high. A
  // doorbell thus reaches the sequencer in the cycle the write is taken.
  logic                          aw_ready_q;
  logic                          b_valid_q;
  logic       [             1:0] b_resp_q;
  logic                          wr_capture;
  word_addr_t                    wr_addr;
  word_t                         wr_data;

  // Protection and byte strobes are ignored by the register map
  // verilator lint_off UNUSEDSIGNAL
  logic                          unused_axil;
  assign unused_axil = ^{axil_req.aw_prot, axil_req.w_strb, axil_req.ar_prot};
  // verilator lint_on UNUSEDSIGNAL

  assign wr_capture = axil_req.aw_valid && axil_req.w_valid && !aw_ready_q && !b_valid_q;
  assign wr_addr    = word_of(axil_req.aw_addr);
  assign wr_data    = axil_req.w_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ready_q <= 1'b0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= AxiRespOkay;
    end else begin
      if (wr_capture) begin
        aw_ready_q <= 1'b1;
        b_resp_q   <= is_mapped(wr_addr) ? AxiRespOkay : AxiRespSlvErr;
      end else if (aw_ready_q) begin
        aw_ready_q <= 1'b0;
        b_valid_q  <= 1'b1;
      end else if (b_valid_q && axil_req.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write decode
  // --------------------------------------------------------------------------
  logic                    wr_ctrl;
  logic                    wr_ring_base;
  logic                    wr_ring_head;
  logic                    wr_ring_tail;
  logic                    wr_int_status;
  logic                    wr_int_enable;
  logic [RingIdxWidth-1:0] new_index;
  logic [RingIdxWidth-1:0] ring_used;
  logic [RingIdxWidth-1:0] new_used;
  logic                    engine_quiet;
  logic                    tail_ok;
  logic                    head_ok;
  logic                    base_ok;
  logic                    doorbell_error;
  logic                    abort_take;

  assign wr_ctrl = wr_capture && wr_addr == word_of(RegCtrl);
  assign wr_ring_base = wr_capture && wr_addr == word_of(RegRingBase);
  assign wr_ring_head = wr_capture && wr_addr == word_of(RegRingHead);
  assign wr_ring_tail = wr_capture && wr_addr == word_of(RegRingTail);
  assign wr_int_status = wr_capture && wr_addr == word_of(RegIntStatus);
  assign wr_int_enable = wr_capture && wr_addr == word_of(RegIntEnable);

  // Ring checks on the values before the write
  assign new_index = wr_data[RingIdxWidth-1:0];
  assign ring_used = ring_tail_q - ring_head;
  assign new_used = new_index - ring_head;
  assign engine_quiet = !enable_q && seq_idle;
  assign tail_ok = new_used >= ring_used && new_used <= RingCapacity;
  assign head_ok = engine_quiet && new_used <= ring_used;
  assign base_ok = engine_quiet;

  assign doorbell_error = (wr_ring_tail && !tail_ok) || (wr_ring_head && !head_ok) ||
      (wr_ring_base && !base_ok);
  assign abort_take = wr_ctrl && wr_data[CtrlAbortBit] && !abort_block_q;

  // --------------------------------------------------------------------------
  // Control and ring registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= 1'b0;
      abort_q         <= 1'b0;
      abort_block_q   <= 1'b0;
      ring_base_q     <= '0;
      ring_tail_q     <= '0;
      head_wr_q       <= 1'b0;
      head_wr_value_q <= '0;
      int_enable_q    <= '0;
    end else begin
      abort_q   <= abort_take;
      head_wr_q <= wr_ring_head && head_ok;

      // ENABLE stays clear from the abort until ABORT_DONE
      if (wr_ctrl) begin
        if (wr_data[CtrlAbortBit] || abort_block_q) enable_q <= 1'b0;
        else enable_q <= wr_data[CtrlEnableBit];
      end

      if (abort_take) abort_block_q <= 1'b1;
      else if (abort_done) abort_block_q <= 1'b0;

      if (wr_ring_base && base_ok) ring_base_q <= wr_data[15:6];
      if (wr_ring_tail && tail_ok) ring_tail_q <= new_index;
      if (wr_ring_head) head_wr_value_q <= new_index;
      if (wr_int_enable) int_enable_q <= wr_data[IntCauses-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt status
  // --------------------------------------------------------------------------
  logic [IntCauses-1:0] int_set;
  logic [IntCauses-1:0] int_clear;
  logic [IntCauses-1:0] int_status_next;
  logic [IntCauses-1:0] int_enable_next;

  always_comb begin
    int_set                   = '0;
    int_set[IntCmdDone]       = retire && retire_irq;
    int_set[IntCmdError]      = retire && retire_error;
    int_set[IntAbortDone]     = abort_done;
    int_set[IntDoorbellError] = doorbell_error;
  end

  // A hardware set beats a software clear of the same bit
  assign int_clear       = wr_int_status ? wr_data[IntCauses-1:0] : '0;
  assign int_status_next = (int_status_q & ~int_clear) | int_set;
  assign int_enable_next = wr_int_enable ? wr_data[IntCauses-1:0] : int_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_next;
      irq_q        <= |(int_status_next & int_enable_next);
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  word_t counter_increment[NumCounters];

  always_comb begin
    counter_increment[CNT_COMMANDS]    = word_t'(retire);
    counter_increment[CNT_ERRORS]      = word_t'(retire && retire_error);
    counter_increment[CNT_NANS]        = retire ? status_wr_entry.nan_count : '0;
    counter_increment[CNT_SUBNORMALS]  = retire ? status_wr_entry.subnormal_count : '0;
    counter_increment[CNT_SATURATIONS] = retire ? status_wr_entry.sat_count : '0;
    counter_increment[CNT_SUPPRESSED]  = retire ? word_t'(status_wr_entry.suppressed) : '0;
    counter_increment[CNT_BUSY_CYCLES] = word_t'(seq_busy);
    counter_increment[CNT_EVENTS]      = word_t'(count_event);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumCounters; i++) counter_q[i] <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        counter_q[i] <= cmx_add_saturate(counter_q[i], counter_increment[i]);
      end
    end
  end

  // ==========================================================================
  // Status table
  // ==========================================================================
  logic                              table_rd;
  logic              [SlotWidth-1:0] table_rd_slot;
  logic                              table_collide;
  logic                              table_wr;
  logic                              table_wr_late_q;
  cmx_status_entry_t                 table_word_entry;

  // The register files leave a read of the word being written undefined. A
  // status write that meets a read of its own slot is therefore held one
  // cycle, so the read returns the old entry. The sequencer keeps the slot
  // and entry stable for that cycle, and no read can be taken in it.
  assign table_rd_slot = axil_req.ar_addr[4+:SlotWidth];
  assign table_collide = status_wr && table_rd && table_rd_slot == status_wr_slot;
  assign table_wr      = (status_wr && !table_collide) || table_wr_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_wr_late_q <= 1'b0;
    else table_wr_late_q <= table_collide;
  end

  cmx_ram_1r1w #(
      .data_t(cmx_status_entry_t),
      .Words (Cfg.ring_entries)
  ) u_status_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (table_wr),
      .wr_addr(status_wr_slot),
      .wr_data(status_wr_entry),
      .rd_en  (table_rd),
      .rd_addr(table_rd_slot),
      .rd_data(table_word_entry)
  );

  // ==========================================================================
  // AXI4-Lite read channel
  // ==========================================================================
  // Register values are sampled in the cycle AR is first seen, so a read
  // and a write taken together return the value before the write. The
  // table word is picked from the RAM output in the handshake cycle.
  logic             ar_ready_q;
  logic             r_valid_q;
  logic       [1:0] r_resp_q;
  word_t            r_data_q;
  logic             rd_table_q;
  logic       [1:0] rd_word_q;
  logic             rd_capture;
  word_addr_t       rd_addr;
  word_t            rd_value;

  assign rd_capture = axil_req.ar_valid && !ar_ready_q && !r_valid_q;
  assign rd_addr    = word_of(axil_req.ar_addr);
  assign table_rd   = rd_capture && is_table(rd_addr);

  always_comb begin
    rd_value = '0;
    if (rd_addr >= word_of(RegCntCommands) && rd_addr <= word_of(RegCntWavefronts)) begin
      rd_value = counter_q[rd_addr[2:0]];
    end else begin
      unique case (rd_addr)
        word_of(RegId): rd_value = IdValue;
        word_of(RegConfig): rd_value = ConfigValue;
        word_of(RegCtrl): rd_value = word_t'(enable_q);
        word_of(RegStatus): rd_value = word_t'({seq_idle, seq_aborting, seq_busy});
        word_of(RegRingBase): rd_value = {16'h0, ring_base_q, 6'h0};
        word_of(RegRingHead): rd_value = word_t'(head_view);
        word_of(RegRingTail): rd_value = word_t'(ring_tail_q);
        word_of(RegIntStatus): rd_value = word_t'(int_status_q);
        word_of(RegIntEnable): rd_value = word_t'(int_enable_q);
        default: rd_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ready_q <= 1'b0;
      r_valid_q  <= 1'b0;
      r_resp_q   <= AxiRespOkay;
      r_data_q   <= '0;
      rd_table_q <= 1'b0;
      rd_word_q  <= '0;
    end else begin
      if (rd_capture) begin
        ar_ready_q <= 1'b1;
        r_resp_q   <= is_mapped(rd_addr) ? AxiRespOkay : AxiRespSlvErr;
        r_data_q   <= rd_value;
        rd_table_q <= is_table(rd_addr);
        rd_word_q  <= rd_addr[1:0];
      end else if (ar_ready_q) begin
        ar_ready_q <= 1'b0;
        r_valid_q  <= 1'b1;
        if (rd_table_q) r_data_q <= table_word_entry[32*rd_word_q+:32];
      end else if (r_valid_q && axil_req.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    axil_rsp          = '0;
    axil_rsp.aw_ready = aw_ready_q;
    axil_rsp.w_ready  = aw_ready_q;
    axil_rsp.b_valid  = b_valid_q;
    axil_rsp.b_resp   = b_resp_q;
    axil_rsp.ar_ready = ar_ready_q;
    axil_rsp.r_valid  = r_valid_q;
    axil_rsp.r_resp   = r_resp_q;
    axil_rsp.r_data   = r_data_q;
  end

  assign irq           = irq_q;
  assign enable        = enable_q;
  assign abort         = abort_q;
  assign ring_base     = {ring_base_q, 6'h0};
  assign ring_tail     = ring_tail_q;
  // A head write lands in the sequencer one cycle late, so a read in that
  // cycle is served from the write register.
  assign head_view     = head_wr_q ? head_wr_value_q : ring_head;
  assign head_wr       = head_wr_q;
  assign head_wr_value = head_wr_value_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (Cfg.ring_entries == 64)
    else $fatal(1, "cmx_csr: the register map assumes a 64-entry ring");

  // A flop whose reset input powers up already low first takes its reset at
  // the first clock edge, so the reset check starts after that edge.
  // The marker exists only for the checks and needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk)
      clocked_q && !rst_n |-> !aw_ready_q && !ar_ready_q && !b_valid_q && !r_valid_q)
  else $error("cmx_csr: AXI ready or response during reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      aw_ready_q |-> axil_req.aw_valid && axil_req.w_valid)
  else $error("cmx_csr: AW or W withdrawn before the handshake");

  assert property (@(posedge clk) disable iff (!rst_n) ar_ready_q |-> axil_req.ar_valid)
  else $error("cmx_csr: AR withdrawn before the handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q && !axil_req.b_ready |=> b_valid_q && $stable(
      b_resp_q
  ))
  else $error("cmx_csr: B response withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q && !axil_req.r_ready |=> r_valid_q && $stable(
      r_resp_q
  ) && $stable(
      r_data_q
  ))
  else $error("cmx_csr: R response withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n) !(aw_ready_q && b_valid_q))
  else $error("cmx_csr: second write taken before its response");

  assert property (@(posedge clk) disable iff (!rst_n) !(ar_ready_q && r_valid_q))
  else $error("cmx_csr: second read taken before its response");

  for (genvar i = 0; i < IntCauses; i++) begin : g_int_assert
    assert property (@(posedge clk) disable iff (!rst_n) int_set[i] |=> int_status_q[i])
    else $error("cmx_csr: interrupt cause %0d lost to a clear", i);
  end

  // The counters are packed into one vector for the check, because Verilator
  // mixes up $past of a signal declared inside a generate loop.
  logic [NumCounters-1:0][31:0] counter_words;

  always_comb begin
    for (int i = 0; i < NumCounters; i++) counter_words[i] = counter_q[i];
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter_assert
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> counter_words[i] >= $past(
        counter_words[i]
    ))
    else $error("cmx_csr: counter %0d wrapped", i);
  end

  assert property (@(posedge clk) disable iff (!rst_n) abort_block_q |-> !enable_q)
  else $error("cmx_csr: ENABLE set while an abort is open");

  assert property (@(posedge clk) disable iff (!rst_n) ring_tail_q - ring_head <= RingCapacity)
  else $error("cmx_csr: ring holds more than its capacity");

  assert property (@(posedge clk) disable iff (!rst_n)
      table_wr_late_q |-> !status_wr && !table_rd && $stable(
      status_wr_slot
  ) && $stable(
      status_wr_entry
  ))
  else $error("cmx_csr: held status write overtaken by another access or changed");
`endif

endmodule
