// ============================================================================
// tests_basic.svh : register, doorbell and coincidence tests
// ============================================================================

// ============================================================================
// Register map
// ============================================================================
task automatic test_regs();
  logic [31:0] value;
  logic [1:0] resp;
  longint unsigned taken;
  longint unsigned seen;
  logic [11:0] unmapped[] = '{
      12'h01C,
      12'h028,
      12'h03C,
      12'h060,
      12'h100,
      12'h7FC,
      12'hC00,
      12'hFFC
  };

  declare_checked(0, 0);
  // reset values
  reg_expect(RegId, CmxIdValue);
  reg_expect(RegConfig, {8'd54, 8'd32, 8'd64, 8'(Dim)});
  reg_expect(RegCtrl, 32'h0);
  reg_expect(RegStatus, 32'h4);
  reg_expect(RegRingBase, 32'h0);
  reg_expect(RegRingHead, 32'h0);
  reg_expect(RegRingTail, 32'h0);
  reg_expect(RegIntStatus, 32'h0);
  reg_expect(RegIntEnable, 32'h0);
  for (int offset = 'h40; offset <= 'h5C; offset += 4) reg_expect(12'(offset), 32'h0);
  if (vif.irq !== 1'b0) fail("irq set after reset");

  // writable fields
  reg_write(RegRingBase, 32'hFFFF_FFFF);
  reg_expect(RegRingBase, 32'h0000_FFC0);
  reg_write(RegRingBase, 32'h0000_1234);
  reg_expect(RegRingBase, 32'h0000_1200);
  reg_write(RegRingBase, 32'h0);
  reg_write(RegIntEnable, 32'hFFFF_FFFF);
  reg_expect(RegIntEnable, 32'hF);
  reg_write(RegIntEnable, 32'h0);
  reg_write(RegCtrl, 32'h1);
  reg_expect(RegCtrl, 32'h1);
  reg_write(RegCtrl, 32'h0);
  reg_expect(RegCtrl, 32'h0);

  // read-only registers ignore writes
  reg_write(RegId, 32'h0);
  reg_expect(RegId, CmxIdValue);
  reg_write(RegConfig, 32'h0);
  reg_expect(RegConfig, {8'd54, 8'd32, 8'd64, 8'(Dim)});
  reg_write(RegStatus, 32'h0);
  reg_expect(RegStatus, 32'h4);
  for (int offset = 'h40; offset <= 'h5C; offset += 4) begin
    reg_write(12'(offset), 32'hFFFF_FFFF);
    reg_expect(12'(offset), 32'h0);
  end

  // addresses outside the map
  foreach (unmapped[i]) begin
    axil_read(unmapped[i], value, resp, taken);
    if (resp != AxiRespSlvErr || value != 0)
      fail($sformatf("read of unmapped 0x%03x gave 0x%08x resp %0d", unmapped[i], value, resp));
    axil_write(unmapped[i], 32'hFFFF_FFFF, resp, taken);
    if (resp != AxiRespSlvErr)
      fail($sformatf("write of unmapped 0x%03x answered %0d", unmapped[i], resp));
  end

  // abort with no command: ABORT_DONE, no status, ABORT reads zero
  reg_write(RegCtrl, 32'h2);
  wait_cycles(20);
  reg_expect(RegCtrl, 32'h0);
  reg_expect(RegIntStatus, 32'h4);
  reg_expect(RegRingHead, 32'h0);
  reg_expect(RegStatus, 32'h4);
  if (vif.irq !== 1'b0) fail("irq set with every cause disabled");

  // irq follows INT_STATUS and INT_ENABLE
  reg_write(RegIntEnable, 32'h4);
  wait_cycles(2);
  if (vif.irq !== 1'b1) fail("irq clear with ABORT_DONE pending and enabled");
  reg_write(RegIntStatus, 32'h0);
  reg_expect(RegIntStatus, 32'h4);
  reg_write(RegIntStatus, 32'hB);
  reg_expect(RegIntStatus, 32'h4);
  reg_write(RegIntStatus, 32'h4);
  reg_expect(RegIntStatus, 32'h0);
  wait_cycles(2);
  if (vif.irq !== 1'b0) fail("irq still set after ABORT_DONE was cleared");

  // doorbell error through the interrupt
  reg_write(RegIntEnable, 32'h8);
  reg_write(RegRingTail, 32'd65);
  wait_irq(seen, 20);
  reg_expect(RegIntStatus, 32'h8);
  reg_expect(RegRingTail, 32'h0);
  reg_write(RegIntStatus, 32'h8);
  reg_write(RegIntEnable, 32'h0);
  reg_expect(RegIntStatus, 32'h0);
endtask

// ============================================================================
// Doorbells and ring moves
// ============================================================================
task automatic test_doorbell();
  cmx_desc_t desc;
  longint unsigned taken;

  declare_checked(68, 0);
  ring_base = 16'h0000;
  reg_write(RegIntEnable, 32'h0);

  // The tracker would read direct head writes as retirements
  tracker_on = 0;
  wait_cycles(10);

  // tail overflow and backwards moves
  reg_write(RegRingTail, 32'd65);
  reg_expect(RegRingTail, 32'd0);
  reg_expect(RegIntStatus, 32'h8);
  reg_write(RegIntStatus, 32'h8);
  reg_write(RegRingTail, 32'd64);
  reg_expect(RegRingTail, 32'd64);
  reg_expect(RegIntStatus, 32'h0);
  reg_write(RegRingTail, 32'd10);
  reg_expect(RegRingTail, 32'd64);
  reg_expect(RegIntStatus, 32'h8);
  reg_write(RegIntStatus, 32'h8);

  // head moves while disabled and idle
  reg_write(RegRingHead, 32'd5);
  reg_expect(RegRingHead, 32'd5);
  reg_expect(RegIntStatus, 32'h0);
  reg_write(RegRingHead, 32'd3);
  reg_expect(RegRingHead, 32'd5);
  reg_expect(RegIntStatus, 32'h8);
  reg_write(RegIntStatus, 32'h8);
  reg_write(RegRingHead, 32'd65);
  reg_expect(RegRingHead, 32'd5);
  reg_expect(RegIntStatus, 32'h8);
  reg_write(RegIntStatus, 32'h8);
  reg_write(RegRingHead, 32'd64);
  reg_expect(RegRingHead, 32'd64);
  reg_expect(RegIntStatus, 32'h0);

  // an empty ring moves to another slot by tail then head
  reg_write(RegRingTail, 32'd70);
  reg_write(RegRingHead, 32'd70);
  reg_expect(RegRingHead, 32'd70);
  reg_expect(RegRingTail, 32'd70);
  reg_expect(RegIntStatus, 32'h0);

  // RING_BASE and RING_HEAD writes are ignored while enabled
  reg_write(RegCtrl, 32'h1);
  reg_write(RegRingBase, 32'h0000_0400);
  reg_expect(RegRingBase, 32'h0);
  reg_expect(RegIntStatus, 32'h8);
  reg_write(RegIntStatus, 32'h8);
  reg_write(RegRingHead, 32'd70);
  reg_expect(RegIntStatus, 32'h8);
  reg_write(RegIntStatus, 32'h8);
  reg_write(RegCtrl, 32'h0);
  wait_cycles(5);

  // ring relocation while disabled and idle
  reg_write(RegRingBase, 32'h0000_0400);
  reg_expect(RegRingBase, 32'h0000_0400);
  reg_expect(RegIntStatus, 32'h0);
  ring_base = 16'h0400;
  alloc_range(16'h0440, 16'hFFC0);

  head_seen   = 7'd70;
  sw_tail     = 7'd70;
  staged_tail = 7'd70;
  tracker_on  = 1;

  // a full ring of 64 commands across the wrap bit
  for (int i = 0; i < 64; i++) begin
    desc = make_gemm(Dim, Dim, 32 * $urandom_range(2, 1));
    stage(desc);
  end
  doorbell(taken);
  reg_expect(RegRingTail, 32'(7'(70 + 64)));
  reg_write(RegRingTail, 32'(7'(71 + 64)));
  reg_expect(RegIntStatus, 32'h8);
  reg_write(RegIntStatus, 32'h8);
  reg_write(RegCtrl, 32'h1);
  wait_retired();
  reg_expect(RegRingHead, 32'(7'(70 + 64)));

  // and a few more after the wrap
  for (int i = 0; i < 4; i++) begin
    desc = make_gemm(Dim + 1, Dim, 40);
    submit(desc);
  end
  wait_retired();
endtask

// ============================================================================
// Coincident register accesses
// ============================================================================
task automatic test_coincident();
  logic            [31:0] old_value;
  logic            [31:0] new_value;
  logic            [31:0] value;
  logic            [ 1:0] read_resp;
  logic            [ 1:0] write_resp;
  longint unsigned        read_taken;
  longint unsigned        write_taken;
  int unsigned            same_cycle;

  declare_checked(0, 0);
  same_cycle = 0;
  tracker_on = 0;
  wait_cycles(10);

  // a read and a write of one register in one cycle
  for (int i = 0; i < 40; i++) begin
    old_value = 32'($urandom_range(15, 0));
    new_value = 32'($urandom_range(15, 0));
    reg_write(RegIntEnable, old_value);
    wait_cycles($urandom_range(2, 0));
    fork
      axil_write(RegIntEnable, new_value, write_resp, write_taken, 0);
      axil_read(RegIntEnable, value, read_resp, read_taken, i % 3);
    join
    if (read_taken <= write_taken && value != old_value)
      fail($sformatf(
           "read in cycle %0d, write in %0d: got 0x%x, expected the old 0x%x",
           read_taken,
           write_taken,
           value,
           old_value
           ));
    if (read_taken > write_taken && value != new_value)
      fail($sformatf(
           "read in cycle %0d new_value write in %0d: got 0x%x, expected 0x%x",
           read_taken,
           write_taken,
           value,
           new_value
           ));
    if (read_taken == write_taken) same_cycle++;
  end
  if (same_cycle == 0) fail("no read and write were taken in the same cycle");
  reg_write(RegIntEnable, 32'h0);
  tracker_on = 1;
endtask
