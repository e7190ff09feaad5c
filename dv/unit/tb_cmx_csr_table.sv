// ============================================================================
// tb_cmx_csr_table.sv : status table reads around a status write
// ============================================================================
module tb_cmx_csr_table;
  import cmx_pkg::*;

  localparam cmx_cfg_t Cfg = cmx_cfg(8);
  localparam int unsigned Slots = Cfg.ring_entries;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned Iterations = 3000;
  localparam int MaxOffset = 2;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                                 clk;
  logic                                 rst_n;
  cmx_axil_req_t                        axil_req;
  cmx_axil_rsp_t                        axil_rsp;
  logic                                 status_wr;
  logic              [   SlotWidth-1:0] status_wr_slot;
  cmx_status_entry_t                    status_wr_entry;

  // Control outputs are not checked here
  // verilator lint_off UNUSEDSIGNAL
  logic                                 irq;
  logic                                 enable;
  logic                                 abort_out;
  logic              [            15:0] ring_base;
  logic              [RingIdxWidth-1:0] ring_tail;
  logic                                 head_wr;
  logic              [RingIdxWidth-1:0] head_wr_value;
  // verilator lint_on UNUSEDSIGNAL

  cmx_csr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .axil_req       (axil_req),
      .axil_rsp       (axil_rsp),
      .irq            (irq),
      .enable         (enable),
      .abort          (abort_out),
      .ring_base      (ring_base),
      .ring_tail      (ring_tail),
      .head_wr        (head_wr),
      .head_wr_value  (head_wr_value),
      .ring_head      ('0),
      .seq_idle       (1'b1),
      .seq_busy       (1'b0),
      .seq_aborting   (1'b0),
      .status_wr      (status_wr),
      .status_wr_slot (status_wr_slot),
      .status_wr_entry(status_wr_entry),
      .retire         (1'b0),
      .retire_irq     (1'b0),
      .retire_error   (1'b0),
      .abort_done     (1'b0),
      .count_event    (1'b0)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Reference table
  // ==========================================================================
  cmx_status_entry_t shadow     [Slots];
  int unsigned       errors;
  int unsigned       collisions;

  function automatic cmx_status_entry_t random_entry();
    cmx_status_entry_t entry;
    entry = {$urandom, $urandom, $urandom, $urandom};
    return entry;
  endfunction

  // Inputs change on the falling edge, so a request set there is taken at
  // the next rising edge.
  task automatic write_entry(int slot, cmx_status_entry_t entry);
    @(negedge clk);
    status_wr       = 1'b1;
    status_wr_slot  = SlotWidth'(slot);
    status_wr_entry = entry;
    @(negedge clk);
    status_wr = 1'b0;
    @(negedge clk);
    shadow[slot] = entry;
  endtask

  // One status write and one table read, with the read taken offset cycles
  // after the write (negative: before it). The slot and entry stay stable in
  // the cycle after the write, as the sequencer keeps them.
  task automatic write_and_read(int write_slot, int read_slot, int word, int offset);
    cmx_status_entry_t        entry;
    cmx_status_entry_t        expected;
    int                       write_at;
    int                       read_at;
    logic              [31:0] want;

    entry    = random_entry();
    write_at = (offset < 0) ? -offset : 0;
    read_at  = write_at + offset;
    expected = (read_slot == write_slot && read_at > write_at) ? entry : shadow[read_slot];
    want     = expected[32*word+:32];
    if (read_slot == write_slot && read_at == write_at) collisions++;

    for (int k = 0; k <= read_at + 2 || k <= write_at + 1; k++) begin
      @(negedge clk);
      status_wr = (k == write_at);
      if (k == write_at) begin
        status_wr_slot  = SlotWidth'(write_slot);
        status_wr_entry = entry;
      end
      axil_req.ar_valid = (k == read_at || k == read_at + 1);
      axil_req.ar_addr  = RegStatusTable + AxilAddrWidth'(16 * read_slot + 4 * word);
      if (k == read_at + 2) begin
        if (!axil_rsp.r_valid || axil_rsp.r_resp != AxiRespOkay) begin
          errors++;
          $display("FAIL no read response, offset %0d", offset);
        end else if (axil_rsp.r_data != want) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL slot %0d word %0d offset %0d (write slot %0d): got %08h, want %08h",
                     read_slot, word, offset, write_slot, axil_rsp.r_data, want);
          end
        end
      end
    end
    @(negedge clk);
    status_wr         = 1'b0;
    axil_req.ar_valid = 1'b0;
    @(negedge clk);
    shadow[write_slot] = entry;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors           = 0;
    collisions       = 0;
    axil_req         = '0;
    axil_req.b_ready = 1'b1;
    axil_req.r_ready = 1'b1;
    status_wr        = 1'b0;
    status_wr_slot   = '0;
    status_wr_entry  = '0;
    rst_n            = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Every slot written once, so no read sees a never-written word
    for (int slot = 0; slot < Slots; slot++) write_entry(slot, random_entry());

    for (int i = 0; i < Iterations; i++) begin
      int write_slot;
      int read_slot;
      write_slot = $urandom_range(Slots - 1);
      read_slot  = ($urandom_range(3) == 0) ? int'($urandom_range(Slots - 1)) : write_slot;
      write_and_read(write_slot, read_slot, $urandom_range(3), $urandom_range(2 * MaxOffset
                     ) - MaxOffset);
    end

    if (collisions == 0) begin
      errors++;
      $display("FAIL no read met a write of its slot");
    end
    $display("%0d reads, %0d in the cycle of a write to their slot", Iterations, collisions);
    if (errors == 0) $display("PASS tb_cmx_csr_table");
    else $display("FAIL tb_cmx_csr_table: %0d errors", errors);
    $finish;
  end

endmodule
