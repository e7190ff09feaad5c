// ============================================================================
// cmx_post.sv : post-processing lanes, parameter sets and counts
// ============================================================================
module cmx_post
  import cmx_pkg::*;
#(
    parameter cmx_cfg_t Cfg = CmxCfgDefault
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               flush,
    input  logic                                               cmd_start,
    // Only the format and clamp fields of the command are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_desc_t                                          cmd,
    // verilator lint_on UNUSEDSIGNAL
    // output tokens
    input  logic                                               tok_valid,
    output logic                                               tok_ready,
    input  cmx_tile_t                                          tok,
    // parameter beats
    input  logic                                               pw_valid,
    input  cmx_param_wr_t                                      pw,
    output logic                                               pset_free,
    // drained rows
    input  logic                                               dr_valid,
    output logic                                               dr_ready,
    input  logic          [    Cfg.dim-1:0][Cfg.acc_width-1:0] dr_acc,
    input  logic          [    Cfg.dim-1:0]                    dr_nan,
    input  logic          [DimIdxWidth-1:0]                    dr_row,
    input  logic                                               dr_last,
    input  logic                                               dr_poison,
    // converted rows
    output logic                                               out_valid,
    input  logic                                               out_ready,
    output logic          [    Cfg.dim-1:0][             31:0] out_data,
    output logic          [DimIdxWidth-1:0]                    out_row,
    output logic                                               out_last,
    output cmx_tile_t                                          out_tile,
    output logic                                               out_poison,
    // per-command counts
    output logic          [           31:0]                    sat_count,
    output logic                                               nan_out
);

  localparam int unsigned Dim = Cfg.dim;
  localparam int unsigned AccWidth = Cfg.acc_width;
  localparam int unsigned ChannelsPerBeat = BeatBits / $bits(cmx_param_t);
  localparam int unsigned SideDepth = 16;
  localparam int unsigned HitWidth = $clog2(Dim + 1);
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = Dim / GroupLanes;

  typedef struct packed {
    logic [1:0]            in_fmt;
    logic [1:0]            out_fmt;
    logic                  clamp_lo_en;
    logic [ClampWidth-1:0] clamp_lo;
    logic                  clamp_hi_en;
    logic [ClampWidth-1:0] clamp_hi;
  } fields_t;

  typedef struct packed {
    cmx_tile_t              tile;
    logic [DimIdxWidth-1:0] row;
    logic                   last;
    logic                   poison;
  } side_t;

  // ==========================================================================
  // Command fields
  // ==========================================================================
  // Every group of eight lanes reads its own registered copy. The keep
  // attribute stops synthesis from merging the copies into one wide net,
  // which no ABC run would buffer because its loads sit inside the lanes.
  fields_t              cmd_fields;
  fields_t [Groups-1:0] group_fields;

  assign cmd_fields = '{
          in_fmt: cmd.in_fmt,
          out_fmt: cmd.out_fmt,
          clamp_lo_en: cmd.clamp_lo_en,
          clamp_lo: cmd.clamp_lo,
          clamp_hi_en: cmd.clamp_hi_en,
          clamp_hi: cmd.clamp_hi
      };

  for (genvar group = 0; group < Groups; group++) begin : g_fields
    fields_t fields_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fields_q <= '0;
      end else begin
        fields_q <= cmd_fields;
      end
    end

    assign group_fields[group] = fields_q;
  end

  // ==========================================================================
  // Parameter sets
  // ==========================================================================
  logic       [1:0][Dim-1:0][31:0] set_bias;
  logic       [1:0][Dim-1:0][15:0] set_scale;
  logic       [1:0][Dim-1:0][ 5:0] set_shift;
  logic       [1:0]                set_poison;
  cmx_param_t                      beat_record[ChannelsPerBeat];

  for (genvar slot = 0; slot < ChannelsPerBeat; slot++) begin : g_record
    assign beat_record[slot] = pw.data[slot*$bits(cmx_param_t)+:$bits(cmx_param_t)];
  end

  always_ff @(posedge clk) begin
    if (pw_valid) begin
      for (int channel = 0; channel < Dim; channel++) begin
        if (pw.pbeat == 3'(channel / ChannelsPerBeat)) begin
          set_bias[pw.pset][channel]  <= beat_record[channel%ChannelsPerBeat].bias;
          set_scale[pw.pset][channel] <= beat_record[channel%ChannelsPerBeat].scale;
          set_shift[pw.pset][channel] <= beat_record[channel%ChannelsPerBeat].shift[5:0];
        end
      end
    end
  end

  // beat 0 opens a fresh set, and an errored beat poisons it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_poison <= '0;
    end else if (flush) begin
      set_poison <= '0;
    end else if (pw_valid) begin
      if (pw.pbeat == '0) set_poison[pw.pset] <= pw.err;
      else if (pw.err) set_poison[pw.pset] <= 1'b1;
    end
  end

  // ==========================================================================
  // Input stage
  // ==========================================================================
  // The lanes advance only while the output skid is empty. The skid state is
  // decided a cycle ahead and registered once for the shared control, once
  // per lane for its pipeline and input registers, and once per lane for its
  // skid and output select.
  logic            skid_valid;
  logic            skid_next;
  logic            advance;
  logic            accept;
  logic            side_push_ready;
  side_t           side_in;
  logic  [Dim-1:0] lane_valid;

  assign skid_next = !flush && !out_ready && (skid_valid || lane_valid[0]);
  assign advance = !skid_valid;
  assign dr_ready = advance && tok_valid && !flush;
  assign accept = dr_valid && dr_ready;
  assign tok_ready = accept && dr_last;

  assign side_in = '{
          tile: tok,
          row: dr_row,
          last: dr_last,
          poison: dr_poison || set_poison[tok.pset]
      };

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else begin
      skid_valid <= skid_next;
    end
  end

  logic [Groups-1:0] group_in_valid;

  for (genvar group = 0; group < Groups; group++) begin : g_valid
    logic in_valid_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_valid_q <= 1'b0;
      end else if (flush) begin
        in_valid_q <= 1'b0;
      end else if (advance) begin
        in_valid_q <= accept;
      end
    end

    assign group_in_valid[group] = in_valid_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pset_free <= 1'b0;
    end else if (flush) begin
      pset_free <= 1'b0;
    end else begin
      pset_free <= accept && dr_last && tok.last_col;
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  logic [Dim-1:0][31:0] lane_data;
  logic [Dim-1:0]       lane_sat;
  logic [Dim-1:0]       lane_nan;
  logic [Dim-1:0]       lane_advance;
  logic [Dim-1:0]       lane_hold;

  for (genvar lane = 0; lane < Dim; lane++) begin : g_lane
    localparam int unsigned Group = lane / GroupLanes;

    logic                advance_q;
    logic                hold_q;
    logic [        31:0] skid_data;
    logic [AccWidth-1:0] in_acc_q;
    logic                in_nan_q;
    logic [        31:0] in_bias_q;
    logic [        15:0] in_scale_q;
    logic [         5:0] in_shift_q;

    // stall copies
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        advance_q <= 1'b1;
      end else begin
        advance_q <= !skid_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q <= 1'b0;
      end else begin
        hold_q <= skid_next;
      end
    end

    assign lane_advance[lane] = advance_q;
    assign lane_hold[lane]    = hold_q;

    // The registers load whenever the lanes advance, and the valid bit marks
    // the cycles that carry a row. The set is read here and nowhere later.
    always_ff @(posedge clk) begin
      if (advance_q) begin
        in_acc_q   <= dr_acc[lane];
        in_nan_q   <= dr_nan[lane];
        in_bias_q  <= set_bias[tok.pset][lane];
        in_scale_q <= set_scale[tok.pset][lane];
        in_shift_q <= set_shift[tok.pset][lane];
      end
    end

    cmx_post_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .en         (advance_q),
        .in_valid   (group_in_valid[Group]),
        .in_acc     (in_acc_q),
        .in_nan     (in_nan_q),
        .in_bias    (in_bias_q),
        .in_scale   (in_scale_q),
        .in_shift   (in_shift_q),
        .in_fmt     (group_fields[Group].in_fmt),
        .out_fmt    (group_fields[Group].out_fmt),
        .clamp_lo_en(group_fields[Group].clamp_lo_en),
        .clamp_lo   (group_fields[Group].clamp_lo),
        .clamp_hi_en(group_fields[Group].clamp_hi_en),
        .clamp_hi   (group_fields[Group].clamp_hi),
        .out_valid  (lane_valid[lane]),
        .out_data   (lane_data[lane]),
        .out_sat    (lane_sat[lane]),
        .out_nan    (lane_nan[lane])
    );

    // output skid
    always_ff @(posedge clk) begin
      if (!hold_q) skid_data <= lane_data[lane];
    end

    assign out_data[lane] = hold_q ? skid_data : lane_data[lane];
  end

  // ==========================================================================
  // Row sideband
  // ==========================================================================
  // Each accepted row pushes its token, index and poison here, and pops them
  // when the writer takes it, so the head always describes the presented row.
  logic side_valid;
  side_t side_head;
  logic side_empty;
  logic side_full;
  logic [$clog2(SideDepth+1)-1:0] side_count;

  cmx_fifo #(
      .data_t(side_t),
      .Depth (SideDepth)
  ) u_side_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(accept),
      .push_ready(side_push_ready),
      .push_data (side_in),
      .pop_valid (side_valid),
      .pop_ready (out_valid && out_ready),
      .pop_data  (side_head),
      .empty     (side_empty),
      .full      (side_full),
      .count     (side_count)
  );

  // ==========================================================================
  // Output row
  // ==========================================================================
  logic lane_leave;

  assign lane_leave = advance && lane_valid[0];

  assign out_valid  = skid_valid || lane_valid[0];
  assign out_row    = side_head.row;
  assign out_last   = side_head.last;
  assign out_tile   = side_head.tile;
  assign out_poison = side_head.poison;

  // ==========================================================================
  // Saturation and NaN counts
  // ==========================================================================
  function automatic logic [HitWidth-1:0] count_ones(input logic [Dim-1:0] bits);
    logic [HitWidth-1:0] partial[Dim];
    for (int index = 0; index < Dim; index++) partial[index] = HitWidth'(bits[index]);
    for (int span = 1; span < Dim; span *= 2) begin
      for (int index = 0; index < Dim; index += 2 * span) begin
        partial[index] = partial[index] + partial[index+span];
      end
    end
    return partial[0];
  endfunction

  // a row leaves the lanes exactly once, and the sideband head is that row
  logic [Dim-1:0] valid_columns;
  logic           valid_row;

  always_comb begin
    for (int lane = 0; lane < Dim; lane++) begin
      valid_columns[lane] = DimCntWidth'(lane) < side_head.tile.cols;
    end
  end

  // A poisoned tile writes nothing, so its elements are not counted either
  assign valid_row = DimCntWidth'(side_head.row) < side_head.tile.rows && !side_head.poison;

  logic [HitWidth-1:0] sat_add;
  logic                nan_seen;
  logic [        32:0] sat_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_add  <= '0;
      nan_seen <= 1'b0;
    end else if (flush) begin
      sat_add  <= '0;
      nan_seen <= 1'b0;
    end else begin
      sat_add  <= (lane_leave && valid_row) ? count_ones(lane_sat & valid_columns) : '0;
      nan_seen <= lane_leave && valid_row && |(lane_nan & valid_columns);
    end
  end

  assign sat_sum = {1'b0, sat_count} + 33'(sat_add);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count <= '0;
      nan_out   <= 1'b0;
    end else if (flush || cmd_start) begin
      sat_count <= '0;
      nan_out   <= 1'b0;
    end else begin
      sat_count <= sat_sum[32] ? '1 : sat_sum[31:0];
      nan_out   <= nan_out || nan_seen;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (Dim == 8 || Dim == 16 || Dim == 32)
    else $fatal(1, "cmx_post: dim must be 8, 16 or 32");

  initial
    assert (SideDepth >= 12)
    else $fatal(1, "cmx_post: sideband FIFO shallower than the pipeline");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> side_push_ready)
  else $error("cmx_post: row accepted with the sideband FIFO full");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> side_valid)
  else $error("cmx_post: output row without sideband");

  assert property (@(posedge clk) disable iff (!rst_n) lane_valid == '0 || lane_valid == '1)
  else $error("cmx_post: lanes out of step");

  // distributed copies
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_advance == {Dim{advance}} && lane_hold == {Dim{skid_valid}})
  else $error("cmx_post: stall copies disagree with the skid");

  assert property (@(posedge clk) disable iff (!rst_n) group_in_valid == '0 || group_in_valid == '1)
  else $error("cmx_post: input valid copies disagree");

  assert property (@(posedge clk) disable iff (!rst_n) group_fields == {Groups{group_fields[0]}})
  else $error("cmx_post: command field copies disagree");

  assert property (@(posedge clk) disable iff (!rst_n || flush)
      group_in_valid[0] || lane_valid[0] || skid_valid |-> $stable(
      group_fields
  ))
  else $error("cmx_post: command fields changed with rows in flight");

  assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      side_head
  ))
  else $error("cmx_post: output changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) pw_valid |-> 32'(pw.pbeat) < Dim / ChannelsPerBeat)
  else $error("cmx_post: parameter beat past the set");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_start |-> side_empty && !skid_valid && group_in_valid == '0 && lane_valid == '0 &&
      !pset_free &&
      sat_add == '0 && !nan_seen)
  else $error("cmx_post: command started with rows in flight");

  assert property (@(posedge clk) disable iff (!rst_n) tok_ready |-> tok_valid)
  else $error("cmx_post: token popped while empty");

  assert property (@(posedge clk) disable iff (!rst_n) !side_full)
  else $error("cmx_post: sideband FIFO filled, pipeline deeper than expected");

  assert property (@(posedge clk) disable iff (!rst_n) group_in_valid[0] |-> side_count != '0)
  else $error("cmx_post: row in flight without sideband");

  assert property (@(posedge clk) disable iff (!rst_n) !(flush || cmd_start) |=> sat_count >= $past(
      sat_count
  ))
  else $error("cmx_post: saturation count wrapped");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk)
      clocked_q && !rst_n |-> !out_valid && lane_valid == '0 && !pset_free && !tok_ready)
  else $error("cmx_post: row or token pop during reset");
`endif

endmodule
