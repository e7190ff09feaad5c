# ============================================================================
# row45.sby : cmx_vec_writer BF16 packing loop bound, miter from reset
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS cmx_pkg.sv cmx_vec_pkg.sv cmx_fifo.sv cmx_fp_encode.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
setundef -anyseq w:u_gate.encoded %ci3
flatten
opt_merge -share_all
opt -fast

[files]
cmx_pkg.sv gold/rtl/cmx_pkg.sv
cmx_vec_pkg.sv gold/rtl/cmx_vec_pkg.sv
cmx_fifo.sv gold/rtl/cmx_fifo.sv
cmx_fp_encode.sv gold/rtl/cmx_fp_encode.sv
gold.sv gold/rtl/cmx_vec_writer.sv
gate.sv gate/rtl/cmx_vec_writer.sv

[file miter.sv]
module miter
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            flush,
    input logic            halt,
    input cmx_vec_desc_t   cmd,
    input logic            cmd_start,
    input logic            oslice_valid,
    input cmx_vec_oslice_t oslice,
    input logic            wr_req_ready
);

  typedef struct packed {
    logic          oslice_ready;
    logic          wr_req_valid;
    cmx_wr_req_t   wr_req;
    logic          row_done_valid;
    cmx_vec_done_t row_done;
    logic [31:0]   sat_count;
    logic          nan_out;
    logic          idle;
  } result_t;

  result_t gold_out;
  result_t gate_out;

  // ==========================================================================
  // Gold and gate on shared inputs
  // ==========================================================================
  cmx_vec_writer u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .halt          (halt),
      .cmd           (cmd),
      .cmd_start     (cmd_start),
      .oslice_valid  (oslice_valid),
      .oslice_ready  (gold_out.oslice_ready),
      .oslice        (oslice),
      .wr_req_valid  (gold_out.wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (gold_out.wr_req),
      .row_done_valid(gold_out.row_done_valid),
      .row_done      (gold_out.row_done),
      .sat_count     (gold_out.sat_count),
      .nan_out       (gold_out.nan_out),
      .idle          (gold_out.idle)
  );

  gate_cmx_vec_writer u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .halt          (halt),
      .cmd           (cmd),
      .cmd_start     (cmd_start),
      .oslice_valid  (oslice_valid),
      .oslice_ready  (gate_out.oslice_ready),
      .oslice        (oslice),
      .wr_req_valid  (gate_out.wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (gate_out.wr_req),
      .row_done_valid(gate_out.row_done_valid),
      .row_done      (gate_out.row_done),
      .sat_count     (gate_out.sat_count),
      .nan_out       (gate_out.nan_out),
      .idle          (gate_out.idle)
  );

  // ==========================================================================
  // Command contract
  // ==========================================================================
  // The command is held between command starts, and a command starts only
  // when the writer holds nothing, as its own assertion at cmd_start states.
  logic          start_q = 1'b1;
  cmx_vec_desc_t cmd_q;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    cmd_q   <= cmd;
  end

  always_comb begin
    if (start_q) assume (!rst_n);
    if (!start_q && rst_n && !cmd_start) assume (cmd == cmd_q);
    if (rst_n && cmd_start) begin
      assume (!u_gold.fill_q && !u_gold.pack_valid && u_gold.queue_empty && !u_gold.half_q &&
              u_gold.pending_q == '0);
    end
  end

  // ==========================================================================
  // Check
  // ==========================================================================
  localparam int unsigned Spare = 16 * VecLanes;
  localparam logic [2*BeatBits-1:0] SpareMask = (2 * BeatBits)'(17'h0ffff) << Spare;

  always_comb assert (gold_out == gate_out);

  // Flops without a reset power up equal in both copies
  always_comb begin
    if (start_q) begin
      assume (u_gold.acc_data_q == u_gate.acc_data_q);
      for (int s = 0; s < FpEncodeLatency; s++) begin
        assume (u_gold.encode_info_q[s] == u_gate.encode_info_q[s]);
        assume (u_gold.encode_nan_q[s] == u_gate.encode_nan_q[s]);
      end
      for (int i = 0; i < 4; i++) begin
        assume (u_gold.u_pack_fifo.mem[i] == u_gate.u_pack_fifo.mem[i]);
      end
      for (int i = 0; i < 2; i++) begin
        assume (u_gold.u_queue.mem[i] == u_gate.u_queue.mem[i]);
      end
    end
  end

  // Inductive strengthening: a pack FIFO entry may differ only in the 16
  // bits past a BF16 slice, and a held entry only while the layout is not
  // PACK_SPLIT, which alone reads them. The layout and the encoder formats
  // follow the held command while a slice is in flight. Every other flop is
  // equal.
  logic [1:0] entry;

  always_comb begin
    assert (u_gold.layout_q == u_gate.layout_q);
    assert (u_gold.final_beat_q == u_gate.final_beat_q);
    assert (u_gold.tail_strb_q == u_gate.tail_strb_q);
    assert (u_gold.y_stride_q == u_gate.y_stride_q);
    assert (u_gold.pending_q == u_gate.pending_q);
    assert (u_gold.lane_fmt_q == u_gate.lane_fmt_q);
    assert (u_gold.encode_valid_q == u_gate.encode_valid_q);
    assert (u_gold.raw == u_gate.raw);
    assert (u_gold.saturated == u_gate.saturated);
    assert (u_gold.fill_q == u_gate.fill_q);
    assert (u_gold.fill_beat_q == u_gate.fill_beat_q);
    assert (u_gold.fill_empty_q == u_gate.fill_empty_q);
    assert (u_gold.fill_cmd_last_q == u_gate.fill_cmd_last_q);
    assert (u_gold.half_q == u_gate.half_q);
    assert (u_gold.acc_data_q == u_gate.acc_data_q);
    assert (u_gold.acc_drop_q == u_gate.acc_drop_q);
    assert (u_gold.acc_sat_q == u_gate.acc_sat_q);
    assert (u_gold.acc_nan_q == u_gate.acc_nan_q);
    assert (u_gold.row_drop_q == u_gate.row_drop_q);
    assert (u_gold.row_addr_q == u_gate.row_addr_q);
    assert (u_gold.row_index_q == u_gate.row_index_q);
    assert (u_gold.held_q == u_gate.held_q);
    for (int s = 0; s < FpEncodeLatency; s++) begin
      assert (u_gold.encode_info_q[s] == u_gate.encode_info_q[s]);
      assert (u_gold.encode_nan_q[s] == u_gate.encode_nan_q[s]);
    end
    assert (u_gold.u_pack_fifo.wr_ptr == u_gate.u_pack_fifo.wr_ptr);
    assert (u_gold.u_pack_fifo.rd_ptr == u_gate.u_pack_fifo.rd_ptr);
    assert (u_gold.u_pack_fifo.fill == u_gate.u_pack_fifo.fill);
    assert (u_gold.u_queue.wr_ptr == u_gate.u_queue.wr_ptr);
    assert (u_gold.u_queue.rd_ptr == u_gate.u_queue.rd_ptr);
    assert (u_gold.u_queue.fill == u_gate.u_queue.fill);
    for (int i = 0; i < 2; i++) begin
      assert (u_gold.u_queue.mem[i] == u_gate.u_queue.mem[i]);
    end

    assert (u_gold.u_pack_fifo.fill <= 3'd4);
    assert (u_gold.u_pack_fifo.wr_ptr == 2'(u_gold.u_pack_fifo.rd_ptr + u_gold.u_pack_fifo.fill));
    assert (u_gold.pending_q == 3'(u_gold.u_pack_fifo.fill) +
            3'(u_gold.encode_valid_q[0]) + 3'(u_gold.encode_valid_q[1]));
    assert (u_gold.pending_q <= 3'd4);
    if (u_gold.pending_q != '0) begin
      assert (u_gold.layout_q == u_gold.layout_d);
      for (int l = 0; l < VecLanes; l++) assert (u_gold.lane_fmt_q[l] == cmd.out_fmt);
    end

    entry = u_gold.u_pack_fifo.rd_ptr;
    for (int i = 0; i < 4; i++) begin
      assert (u_gold.u_pack_fifo.mem[i].info == u_gate.u_pack_fifo.mem[i].info);
      assert (u_gold.u_pack_fifo.mem[i].sat == u_gate.u_pack_fifo.mem[i].sat);
      assert (u_gold.u_pack_fifo.mem[i].nan == u_gate.u_pack_fifo.mem[i].nan);
      assert (((u_gold.u_pack_fifo.mem[i].bytes ^ u_gate.u_pack_fifo.mem[i].bytes) &
               ~SpareMask) == '0);
      if (i < int'(u_gold.u_pack_fifo.fill)) begin
        assert (u_gold.u_pack_fifo.mem[entry] == u_gate.u_pack_fifo.mem[entry] ||
                u_gold.layout_q != 2'd0);
      end
      entry = entry + 1'b1;
    end
  end

endmodule
