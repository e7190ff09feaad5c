// ============================================================================
// cmx_stage_a.sv : A response tracking and transpose buffer
// ============================================================================
module cmx_stage_a #(
    parameter cmx_pkg::cmx_cfg_t Cfg      = cmx_pkg::CmxCfgDefault,
    parameter type               rd_rsp_t = cmx_pkg::cmx_rd_rsp_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     flush,
    input  logic                                     cmd_start,
    // Only the input format and NaN policy fields are read here
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_pkg::cmx_desc_t                       cmd,
    // verilator lint_on UNUSEDSIGNAL
    // entries from cmx_agen_a
    input  logic                                     ent_valid,
    input  cmx_pkg::cmx_a_entry_t                    ent,
    // read responses
    input  logic                                     rsp_valid,
    input  rd_rsp_t                                  rsp,
    output logic                                     slot_free,
    // column stream to cmx_feed
    output logic                                     col_valid,
    input  logic                                     col_ready,
    output logic                  [Cfg.dim-1:0][7:0] col_data,
    output logic                                     col_first,
    output logic                                     col_last,
    output logic                                     col_poison,
    // per-command screen counts
    output logic                  [       31:0]      nan_count,
    output logic                  [       31:0]      subnormal_count,
    output logic                                     nan_zeroed
);

  import cmx_pkg::*;

  localparam int unsigned Dim = Cfg.dim;
  localparam int unsigned Slots = Cfg.a_slots;
  localparam int unsigned RowIdxWidth = (Dim > 1) ? $clog2(Dim) : 1;
  localparam int unsigned ColIdxWidth = $clog2(BeatBytes);
  localparam int unsigned LaneCountWidth = $clog2(BeatBytes + 1);
  // The read mux stops counting a read when the port answers, one cycle
  // before the response reaches this tracker, so one extra entry is needed.
  localparam int unsigned TrackDepth = Cfg.rd_outstanding + 1;

  typedef logic [BeatBytes-1:0][7:0] beat_t;

  typedef struct packed {
    logic [ASlotWidth-1:0]  slot;
    logic [RowIdxWidth-1:0] row;
    logic [5:0]             width;
  } track_t;

  // --------------------------------------------------------------------------
  // Static command fields
  // --------------------------------------------------------------------------
  logic screen_en;
  logic zero_nan;

  // cmd is stable two cycles before the first token, so one register stage
  // is safe here and keeps the fan-out off the sequencer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      screen_en <= 1'b0;
      zero_nan  <= 1'b0;
    end else begin
      screen_en <= (cmd.in_fmt == IN_E4_E4);
      zero_nan  <= (cmd.nan_policy == NAN_ZERO);
    end
  end

  // --------------------------------------------------------------------------
  // Read tracker
  // --------------------------------------------------------------------------
  logic track_push;
  logic track_ready;
  track_t track_in;
  logic track_valid;
  track_t track_head;
  logic track_empty;
  logic track_full;
  logic [$clog2(TrackDepth+1)-1:0] track_count;

  assign track_push     = ent_valid && ent.read;
  assign track_in.slot  = ent.slot;
  assign track_in.row   = RowIdxWidth'(ent.row);
  assign track_in.width = ent.width;

  cmx_fifo #(
      .data_t(track_t),
      .Depth (TrackDepth)
  ) u_tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(track_push),
      .push_ready(track_ready),
      .push_data (track_in),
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
  logic   beat_valid;
  track_t beat_entry;
  logic   beat_err;
  beat_t  beat_data;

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
  // Width mask, error zeroing and screen
  // --------------------------------------------------------------------------
  beat_t                      beat_masked;
  beat_t                      beat_screened;
  logic  [LaneCountWidth-1:0] beat_nans;
  logic  [LaneCountWidth-1:0] beat_subnormals;
  logic                       beat_zeroed;

  always_comb begin
    for (int k = 0; k < BeatBytes; k++) begin
      if (beat_err || (6'(k) >= beat_entry.width)) beat_masked[k] = 8'h00;
      else beat_masked[k] = beat_data[k];
    end
  end

  cmx_screen #(
      .Lanes(BeatBytes)
  ) u_screen (
      .enable         (screen_en),
      .zero_nan       (zero_nan),
      .in_data        (beat_masked),
      .out_data       (beat_screened),
      .nan_count      (beat_nans),
      .subnormal_count(beat_subnormals),
      .nan_zeroed     (beat_zeroed)
  );

  // --------------------------------------------------------------------------
  // Transpose slots
  // --------------------------------------------------------------------------
  logic [      Slots-1:0][        Dim-1:0]      row_written;
  logic [      Slots-1:0][        Dim-1:0]      row_zero;
  logic [      Slots-1:0][        Dim-1:0][7:0] row_out;
  logic [      Slots-1:0]                       slot_poison;
  logic [      Slots-1:0]                       slot_first;
  logic [      Slots-1:0]                       slot_last;
  logic [      Slots-1:0][ColIdxWidth-1:0]      slot_last_col;
  logic [      Slots-1:0]                       slot_shift;
  logic [      Slots-1:0][        Dim-1:0]      zero_we;
  logic [      Slots-1:0][        Dim-1:0]      beat_we;
  logic [ ASlotWidth-1:0]                       head;
  logic [ColIdxWidth-1:0]                       col;
  logic                                         col_take;
  logic                                         head_done;

  always_comb begin
    zero_we = '0;
    beat_we = '0;
    for (int s = 0; s < Slots; s++) begin
      for (int r = 0; r < Dim; r++) begin
        zero_we[s][r] = ent_valid && !ent.read && (ent.slot == ASlotWidth'(s))
                        && (ent.row == DimIdxWidth'(r));
        beat_we[s][r] = beat_valid && (beat_entry.slot == ASlotWidth'(s))
                        && (beat_entry.row == RowIdxWidth'(r));
      end
      slot_shift[s] = col_take && (head == ASlotWidth'(s));
    end
  end

  // Row shift registers
  // A response lands in its row with byte k in byte k. Each column taken from
  // the head slot moves its rows one byte toward byte 0, where the column is
  // read, so byte 0 holds column col. The top byte keeps its value on a shift,
  // and the copies it leaves behind lie past the last column taken.
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    for (genvar r = 0; r < Dim; r++) begin : g_row
      beat_t row_bytes;

      always_ff @(posedge clk) begin
        if (beat_we[s][r]) row_bytes <= beat_screened;
        else if (slot_shift[s]) row_bytes <= {row_bytes[BeatBytes-1], row_bytes[BeatBytes-1:1]};
      end

      assign row_out[s][r] = row_bytes[0];
    end
  end

  // Zero rows
  // A zero entry only sets the flag of its row, which masks the row on the
  // column output. The row bytes are left as they were.
  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      for (int r = 0; r < Dim; r++) begin
        if (zero_we[s][r]) row_zero[s][r] <= 1'b1;
        else if (beat_we[s][r]) row_zero[s][r] <= 1'b0;
      end
    end
  end

  // Chunk attributes, identical on every entry of a chunk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_first    <= '0;
      slot_last     <= '0;
      slot_last_col <= '0;
    end else if (flush) begin
      slot_first    <= '0;
      slot_last     <= '0;
      slot_last_col <= '0;
    end else if (ent_valid) begin
      slot_first[ent.slot]    <= ent.first;
      slot_last[ent.slot]     <= ent.last;
      slot_last_col[ent.slot] <= ColIdxWidth'(ent.width - 6'd1);
    end
  end

  // Fill and poison state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_written <= '0;
      slot_poison <= '0;
    end else if (flush) begin
      row_written <= '0;
      slot_poison <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (head_done && (head == ASlotWidth'(s))) begin
          row_written[s] <= '0;
          slot_poison[s] <= 1'b0;
        end else begin
          row_written[s] <= row_written[s] | zero_we[s] | beat_we[s];
          if (beat_valid && beat_err && (beat_entry.slot == ASlotWidth'(s))) slot_poison[s] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column read
  // --------------------------------------------------------------------------
  assign col_valid  = &row_written[head];
  assign col_take   = col_valid && col_ready;
  assign head_done  = col_take && (col == slot_last_col[head]);
  assign col_first  = slot_first[head] && (col == '0);
  assign col_last   = slot_last[head] && (col == slot_last_col[head]);
  assign col_poison = slot_poison[head];

  always_comb begin
    for (int r = 0; r < Dim; r++) col_data[r] = row_zero[head][r] ? 8'h00 : row_out[head][r];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head      <= '0;
      col       <= '0;
      slot_free <= 1'b0;
    end else if (flush) begin
      head      <= '0;
      col       <= '0;
      slot_free <= 1'b0;
    end else begin
      slot_free <= head_done;
      if (head_done) begin
        col  <= '0;
        head <= (head == ASlotWidth'(Slots - 1)) ? '0 : head + 1'b1;
      end else if (col_take) begin
        col <= col + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Screen counters
  // --------------------------------------------------------------------------
  logic screen_pending;

  cmx_screen_count #(
      .Lanes(BeatBytes)
  ) u_screen_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cmd_start      (cmd_start),
      .beat_valid     (beat_valid),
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
    assert (Slots >= 2 && Slots <= (1 << ASlotWidth))
    else $fatal(1, "cmx_stage_a: a_slots out of range");

  assert property (@(posedge clk) disable iff (!rst_n) track_push |-> track_ready && !track_full)
  else $error("cmx_stage_a: tracker overflow");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> track_valid)
  else $error("cmx_stage_a: response with no open read");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ent_valid |-> ent.slot < ASlotWidth'(Slots) && 32'(ent.row) < Dim
                   && ent.width >= 6'd1 && ent.width <= 6'(BeatBytes))
  else $error("cmx_stage_a: entry out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ent_valid |-> !row_written[ent.slot][RowIdxWidth'(ent.row)])
  else $error("cmx_stage_a: entry for a row already written");

  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid |-> !row_written[beat_entry.slot][beat_entry.row])
  else $error("cmx_stage_a: response for a row already written");

  assert property (@(posedge clk) disable iff (!rst_n) (zero_we & beat_we) == '0)
  else $error("cmx_stage_a: zero entry and response on one row");

  assert property (@(posedge clk) disable iff (!rst_n) head_done |-> &row_written[head])
  else $error("cmx_stage_a: slot freed before it was full");

  for (genvar s = 0; s < Slots; s++) begin : g_shift_assert
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_shift[s] |-> &row_written[s] && (zero_we[s] | beat_we[s]) == '0)
    else $error("cmx_stage_a: slot %0d written while it shifts", s);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   col_valid && !col_ready && !flush |=> col_valid && $stable(
      col_data
  ) && $stable(
      col_first
  ) && $stable(
      col_last
  ) && $stable(
      col_poison
  ))
  else $error("cmx_stage_a: column withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_start |-> track_empty && track_count == '0 && !beat_valid && !screen_pending
                   && row_written == '0 && slot_poison == '0 && col == '0 && !slot_free)
  else $error("cmx_stage_a: command started with staging not empty");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !col_valid && !slot_free)
  else $error("cmx_stage_a: column or slot release during reset");

  assert property (@(posedge clk) disable iff (!rst_n) !(flush || cmd_start) |=> nan_count >= $past(
      nan_count
  ) && subnormal_count >= $past(
      subnormal_count
  ))
  else $error("cmx_stage_a: screen count wrapped");
`endif

endmodule
