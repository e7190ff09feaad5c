# ============================================================================
# row16.sby : cmx_stage_b reset value of int4_b, miter from reset
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS cmx_pkg.sv cmx_fifo.sv cmx_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv cmx_ram_1r1w.sv cmx_ram_fifo.sv cmx_screen.sv cmx_screen_count.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
flatten
opt_merge -share_all
opt -fast

[files]
cmx_pkg.sv gold/rtl/cmx_pkg.sv
cmx_fifo.sv gold/rtl/cmx_fifo.sv
cmx_regfile_model.sv gold/rtl/cmx_regfile_model.sv
fakeregfile_32x46.sv gold/rtl/fakeregfile_32x46.sv
fakeregfile_64x64.sv gold/rtl/fakeregfile_64x64.sv
fakeregfile_128x64.sv gold/rtl/fakeregfile_128x64.sv
cmx_ram_1r1w.sv gold/rtl/cmx_ram_1r1w.sv
cmx_ram_fifo.sv gold/rtl/cmx_ram_fifo.sv
cmx_screen.sv gold/rtl/cmx_screen.sv
cmx_screen_count.sv gold/rtl/cmx_screen_count.sv
gold.sv gold/rtl/cmx_stage_b.sv
gate.sv gate/rtl/cmx_stage_b.sv

[file miter.sv]
module miter
  import cmx_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         cmd_start,
    input cmx_desc_t    cmd,
    input logic         ent_valid,
    input cmx_b_entry_t ent,
    input logic         rsp_valid,
    input cmx_rd_rsp_t  rsp,
    input logic         row_ready
);

  localparam int unsigned Dim = CmxCfgDefault.dim;
  localparam int unsigned TrackDepth = CmxCfgDefault.rd_outstanding + 1;
  localparam int unsigned FifoDepth = CmxCfgDefault.b_fifo_depth;
  localparam int unsigned RowColumns = (8 * Dim + 1 + 45) / 46;

  typedef struct packed {
    logic                row_valid;
    logic [Dim-1:0][7:0] row_data;
    logic                row_err;
    logic                credit_ret;
    logic                pw_valid;
    cmx_param_wr_t       pw;
    logic [31:0]         nan_count;
    logic [31:0]         subnormal_count;
    logic                nan_zeroed;
  } result_t;

  result_t gold_out;
  result_t gate_out;

  // ==========================================================================
  // Gold and gate on shared inputs
  // ==========================================================================
  cmx_stage_b u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cmd_start      (cmd_start),
      .cmd            (cmd),
      .ent_valid      (ent_valid),
      .ent            (ent),
      .rsp_valid      (rsp_valid),
      .rsp            (rsp),
      .row_valid      (gold_out.row_valid),
      .row_ready      (row_ready),
      .row_data       (gold_out.row_data),
      .row_err        (gold_out.row_err),
      .credit_ret     (gold_out.credit_ret),
      .pw_valid       (gold_out.pw_valid),
      .pw             (gold_out.pw),
      .nan_count      (gold_out.nan_count),
      .subnormal_count(gold_out.subnormal_count),
      .nan_zeroed     (gold_out.nan_zeroed)
  );

  gate_cmx_stage_b u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cmd_start      (cmd_start),
      .cmd            (cmd),
      .ent_valid      (ent_valid),
      .ent            (ent),
      .rsp_valid      (rsp_valid),
      .rsp            (rsp),
      .row_valid      (gate_out.row_valid),
      .row_ready      (row_ready),
      .row_data       (gate_out.row_data),
      .row_err        (gate_out.row_err),
      .credit_ret     (gate_out.credit_ret),
      .pw_valid       (gate_out.pw_valid),
      .pw             (gate_out.pw),
      .nan_count      (gate_out.nan_count),
      .subnormal_count(gate_out.subnormal_count),
      .nan_zeroed     (gate_out.nan_zeroed)
  );

  // ==========================================================================
  // Start and check
  // ==========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  // Flops without a reset power up equal in both copies
  always_comb begin
    if (start_q) begin
      assume (!rst_n);
      assume (u_gold.beat_entry == u_gate.beat_entry);
      assume (u_gold.beat_err == u_gate.beat_err);
      assume (u_gold.beat_data == u_gate.beat_data);
      assume (u_gold.u_screen_count.tally_nans == u_gate.u_screen_count.tally_nans);
      assume (u_gold.u_screen_count.tally_subnormals == u_gate.u_screen_count.tally_subnormals);
      assume (u_gold.u_screen_count.tally_zeroed == u_gate.u_screen_count.tally_zeroed);
      for (int i = 0; i < TrackDepth; i++) begin
        assume (u_gold.u_tracker.mem[i] == u_gate.u_tracker.mem[i]);
      end
      assume (u_gold.u_row_fifo.stage_head == u_gate.u_row_fifo.stage_head);
      assume (u_gold.u_row_fifo.stage_next == u_gate.u_row_fifo.stage_next);
    end
  end

  always_comb assert (gold_out == gate_out);

  // Inductive strengthening: int4_b may differ only while no beat is held,
  // and every other flop is equal.
  always_comb begin
    assert (!u_gold.beat_valid || u_gold.int4_b == u_gate.int4_b);
    assert (u_gold.screen_en == u_gate.screen_en);
    assert (u_gold.zero_nan == u_gate.zero_nan);
    assert (u_gold.beat_valid == u_gate.beat_valid);
    assert (u_gold.beat_entry == u_gate.beat_entry);
    assert (u_gold.beat_err == u_gate.beat_err);
    assert (u_gold.beat_data == u_gate.beat_data);
    assert (u_gold.u_screen_count.tally_valid == u_gate.u_screen_count.tally_valid);
    assert (u_gold.u_screen_count.tally_nans == u_gate.u_screen_count.tally_nans);
    assert (u_gold.u_screen_count.tally_subnormals == u_gate.u_screen_count.tally_subnormals);
    assert (u_gold.u_screen_count.tally_zeroed == u_gate.u_screen_count.tally_zeroed);
    assert (u_gold.u_screen_count.nan_count == u_gate.u_screen_count.nan_count);
    assert (u_gold.u_screen_count.subnormal_count == u_gate.u_screen_count.subnormal_count);
    assert (u_gold.u_screen_count.nan_zeroed == u_gate.u_screen_count.nan_zeroed);
    assert (u_gold.u_tracker.wr_ptr == u_gate.u_tracker.wr_ptr);
    assert (u_gold.u_tracker.rd_ptr == u_gate.u_tracker.rd_ptr);
    assert (u_gold.u_tracker.fill == u_gate.u_tracker.fill);
    assert (u_gold.u_tracker.rd_ptr < TrackDepth && u_gold.u_tracker.wr_ptr < TrackDepth);
    assert (u_gold.u_row_fifo.wr_ptr == u_gate.u_row_fifo.wr_ptr);
    assert (u_gold.u_row_fifo.rd_ptr == u_gate.u_row_fifo.rd_ptr);
    assert (u_gold.u_row_fifo.fill == u_gate.u_row_fifo.fill);
    assert (u_gold.u_row_fifo.ram_fill == u_gate.u_row_fifo.ram_fill);
    assert (u_gold.u_row_fifo.read_pending == u_gate.u_row_fifo.read_pending);
    assert (u_gold.u_row_fifo.stage_fill == u_gate.u_row_fifo.stage_fill);
    assert (u_gold.u_row_fifo.stage_head == u_gate.u_row_fifo.stage_head);
    assert (u_gold.u_row_fifo.stage_next == u_gate.u_row_fifo.stage_next);
    // The RAM never reads the word it writes, which the model answers with X
    assert (u_gold.u_row_fifo.fill <= FifoDepth);
    assert (u_gold.u_row_fifo.ram_fill <= FifoDepth);
    assert (int'(u_gold.u_row_fifo.stage_fill) + int'(u_gold.u_row_fifo.read_pending) <= 2);
    assert (int'(u_gold.u_row_fifo.fill) == int'(u_gold.u_row_fifo.ram_fill) +
            int'(u_gold.u_row_fifo.read_pending) + int'(u_gold.u_row_fifo.stage_fill));
    assert (u_gold.u_row_fifo.wr_ptr == 5'(u_gold.u_row_fifo.rd_ptr + u_gold.u_row_fifo.ram_fill));
    for (int i = 0; i < TrackDepth; i++) begin
      assert (u_gold.u_tracker.mem[i] == u_gate.u_tracker.mem[i]);
    end
  end

  // Register-file columns of the row FIFO, held equal like the other flops
  for (genvar c = 0; c < RowColumns; c++) begin : g_column
    always_comb begin
      if (start_q) begin
        assume (u_gold.u_row_fifo.u_ram.g_macro.g_column[c].g_32x46.u_macro.u_model.rdata_out ==
                u_gate.u_row_fifo.u_ram.g_macro.g_column[c].g_32x46.u_macro.u_model.rdata_out);
        for (int i = 0; i < FifoDepth; i++) begin
          assume (u_gold.u_row_fifo.u_ram.g_macro.g_column[c].g_32x46.u_macro.u_model.mem[i] ==
                  u_gate.u_row_fifo.u_ram.g_macro.g_column[c].g_32x46.u_macro.u_model.mem[i]);
        end
      end
    end

    // The read data is defined only in the cycle after a read
    always_comb begin
      assert (!u_gold.u_row_fifo.read_pending ||
              u_gold.u_row_fifo.u_ram.g_macro.g_column[c].g_32x46.u_macro.u_model.rdata_out ==
              u_gate.u_row_fifo.u_ram.g_macro.g_column[c].g_32x46.u_macro.u_model.rdata_out);
      for (int i = 0; i < FifoDepth; i++) begin
        assert (u_gold.u_row_fifo.u_ram.g_macro.g_column[c].g_32x46.u_macro.u_model.mem[i] ==
                u_gate.u_row_fifo.u_ram.g_macro.g_column[c].g_32x46.u_macro.u_model.mem[i]);
      end
    end
  end

endmodule
