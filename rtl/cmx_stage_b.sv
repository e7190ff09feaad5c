// ============================================================================
// cmx_stage_b.sv : B response tracking, unpack and row FIFO
// ============================================================================
module cmx_stage_b #(
    parameter cmx_pkg::cmx_cfg_t Cfg      = cmx_pkg::CmxCfgDefault,
    parameter type               rd_rsp_t = cmx_pkg::cmx_rd_rsp_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      flush,
    input  logic                                      cmd_start,
    // Only the input format and NaN policy fields are read here
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_pkg::cmx_desc_t                        cmd,
    // verilator lint_on UNUSEDSIGNAL
    // entries from cmx_agen_b
    input  logic                                      ent_valid,
    input  cmx_pkg::cmx_b_entry_t                     ent,
    // read responses
    input  logic                                      rsp_valid,
    input  rd_rsp_t                                   rsp,
    // row stream to cmx_feed
    output logic                                      row_valid,
    input  logic                                      row_ready,
    output logic                   [Cfg.dim-1:0][7:0] row_data,
    output logic                                      row_err,
    output logic                                      credit_ret,
    // parameter beats to cmx_post
    output logic                                      pw_valid,
    output cmx_pkg::cmx_param_wr_t                    pw,
    // per-command screen counts
    output logic                   [       31:0]      nan_count,
    output logic                   [       31:0]      subnormal_count,
    output logic                                      nan_zeroed
);

  import cmx_pkg::*;

  localparam int unsigned Dim = Cfg.dim;
  localparam int unsigned DimLog2 = $clog2(Dim);
  localparam int unsigned ByteSlices = BeatBytes / Dim;
  localparam int unsigned NibbleSlices = 2 * BeatBytes / Dim;
  localparam int unsigned LaneCountWidth = $clog2(Dim + 1);
  // The read mux stops counting a read when the port answers, one cycle
  // before the response reaches this tracker, so one extra entry is needed.
  localparam int unsigned TrackDepth = Cfg.rd_outstanding + 1;
  localparam int unsigned FifoDepth = Cfg.b_fifo_depth;

  typedef struct packed {
    logic                err;
    logic [Dim-1:0][7:0] data;
  } b_row_t;

  // --------------------------------------------------------------------------
  // Static command fields
  // --------------------------------------------------------------------------
  logic screen_en;
  logic zero_nan;
  logic int4_b;

  // cmd is stable two cycles before the first token, so one register stage
  // is safe here and keeps the fan-out off the sequencer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      screen_en <= 1'b0;
      zero_nan  <= 1'b0;
      int4_b    <= 1'b0;
    end else begin
      screen_en <= (cmd.in_fmt == IN_E4_E4);
      zero_nan  <= (cmd.nan_policy == NAN_ZERO);
      int4_b    <= (cmd.in_fmt == IN_I8_I4);
    end
  end

  // --------------------------------------------------------------------------
  // Read tracker
  // --------------------------------------------------------------------------
  logic                                    track_ready;
  logic                                    track_valid;
  cmx_b_entry_t                            track_head;
  logic                                    track_empty;
  logic                                    track_full;
  logic         [$clog2(TrackDepth+1)-1:0] track_count;

  cmx_fifo #(
      .data_t(cmx_b_entry_t),
      .Depth (TrackDepth)
  ) u_tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(ent_valid),
      .push_ready(track_ready),
      .push_data (ent),
      .pop_valid (track_valid),
      .pop_ready (rsp_valid),
      .pop_data  (track_head),
      .empty     (track_empty),
      .full      (track_full),
      .count     (track_count)
  );

  // --------------------------------------------------------------------------
  // Response register
  // --------------------------------------------------------------------------
  logic                        beat_valid;
  cmx_b_entry_t                beat_entry;
  logic                        beat_err;
  logic         [BeatBits-1:0] beat_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid <= 1'b0;
    else if (flush) beat_valid <= 1'b0;
    else beat_valid <= rsp_valid;
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      beat_entry <= track_head;
      beat_err   <= rsp.err;
      beat_data  <= rsp.data;
    end
  end

  // --------------------------------------------------------------------------
  // Parameter beats
  // --------------------------------------------------------------------------
  assign pw_valid = beat_valid && beat_entry.param;
  assign pw.pset  = beat_entry.pset;
  assign pw.pbeat = beat_entry.pbeat;
  assign pw.err   = beat_err;
  assign pw.data  = beat_data;

  // --------------------------------------------------------------------------
  // Row select, unpack and mask
  // --------------------------------------------------------------------------
  logic [  ByteSlices-1:0][Dim-1:0][7:0] beat_bytes;
  logic [NibbleSlices-1:0][Dim-1:0][3:0] beat_nibbles;
  logic [             5:0]               slice;
  logic [         Dim-1:0][    7:0]      byte_row;
  logic [         Dim-1:0][    3:0]      nibble_row;
  logic [         Dim-1:0][    7:0]      row_masked;

  assign beat_bytes   = beat_data;
  assign beat_nibbles = beat_data;

  // lane is a multiple of DIM, so only the slice index is decoded
  assign slice        = beat_entry.lane >> DimLog2;

  always_comb begin
    byte_row   = '0;
    nibble_row = '0;
    for (int s = 0; s < ByteSlices; s++) begin
      if (slice == 6'(s)) byte_row = beat_bytes[s];
    end
    for (int s = 0; s < NibbleSlices; s++) begin
      if (slice == 6'(s)) nibble_row = beat_nibbles[s];
    end
  end

  always_comb begin
    for (int i = 0; i < Dim; i++) begin
      if (beat_err || (DimCntWidth'(i) >= beat_entry.cols)) row_masked[i] = 8'h00;
      else if (int4_b) row_masked[i] = {{4{nibble_row[i][3]}}, nibble_row[i]};
      else row_masked[i] = byte_row[i];
    end
  end

  // --------------------------------------------------------------------------
  // Screen
  // --------------------------------------------------------------------------
  b_row_t                      row_in;
  logic   [LaneCountWidth-1:0] beat_nans;
  logic   [LaneCountWidth-1:0] beat_subnormals;
  logic                        beat_zeroed;

  assign row_in.err = beat_err;

  cmx_screen #(
      .Lanes(Dim)
  ) u_screen (
      .enable         (screen_en),
      .zero_nan       (zero_nan),
      .in_data        (row_masked),
      .out_data       (row_in.data),
      .nan_count      (beat_nans),
      .subnormal_count(beat_subnormals),
      .nan_zeroed     (beat_zeroed)
  );

  // --------------------------------------------------------------------------
  // Row FIFO
  // --------------------------------------------------------------------------
  logic row_push;
  logic fifo_ready;
  b_row_t row_out;
  logic fifo_empty;
  logic fifo_full;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;

  assign row_push = beat_valid && !beat_entry.param;

  // Register-file macros at Dim 32, flops at Dim 8
  cmx_ram_fifo #(
      .data_t(b_row_t),
      .Depth (FifoDepth)
  ) u_row_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(row_push),
      .push_ready(fifo_ready),
      .push_data (row_in),
      .pop_valid (row_valid),
      .pop_ready (row_ready),
      .pop_data  (row_out),
      .empty     (fifo_empty),
      .full      (fifo_full),
      .count     (fifo_count)
  );

  assign row_data   = row_out.data;
  assign row_err    = row_out.err;
  assign credit_ret = row_valid && row_ready;

  // --------------------------------------------------------------------------
  // Screen counters
  // --------------------------------------------------------------------------
  logic screen_pending;

  cmx_screen_count #(
      .Lanes(Dim)
  ) u_screen_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cmd_start      (cmd_start),
      .beat_valid     (row_push),
      .beat_nans      (beat_nans),
      .beat_subnormals(beat_subnormals),
      .beat_zeroed    (beat_zeroed),
      .nan_count      (nan_count),
      .subnormal_count(subnormal_count),
      .nan_zeroed     (nan_zeroed),
      .pending        (screen_pending)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (Dim >= 1 && BeatBytes % Dim == 0)
    else $fatal(1, "cmx_stage_b: DIM must divide the beat");

  assert property (@(posedge clk) disable iff (!rst_n) ent_valid |-> track_ready && !track_full)
  else $error("cmx_stage_b: tracker overflow");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> track_valid)
  else $error("cmx_stage_b: response with no open read");

  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> fifo_ready && !fifo_full)
  else $error("cmx_stage_b: row FIFO overflow, credit lost");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ent_valid && !ent.param |-> ent.cols >= DimCntWidth'(1)
                   && ent.cols <= DimCntWidth'(Dim) && (ent.lane & 6'(Dim - 1)) == '0)
  else $error("cmx_stage_b: row entry cols or lane out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ent_valid && !ent.param && cmd.in_fmt != IN_I8_I4 |-> ent.lane < 6'(BeatBytes))
  else $error("cmx_stage_b: 8-bit lane past the beat");

  assert property (@(posedge clk) disable iff (!rst_n)
                   row_valid && !row_ready && !flush |=> row_valid && $stable(
      row_data
  ) && $stable(
      row_err
  ))
  else $error("cmx_stage_b: row withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_start |-> track_empty && track_count == '0 && fifo_empty
                   && fifo_count == '0 && !beat_valid && !screen_pending)
  else $error("cmx_stage_b: command started with staging not empty");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !row_valid && !pw_valid && !credit_ret)
  else $error("cmx_stage_b: row or parameter beat during reset");

  assert property (@(posedge clk) disable iff (!rst_n) !(flush || cmd_start) |=> nan_count >= $past(
      nan_count
  ) && subnormal_count >= $past(
      subnormal_count
  ))
  else $error("cmx_stage_b: screen count wrapped");
`endif

endmodule
