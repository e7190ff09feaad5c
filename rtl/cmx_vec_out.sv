// ============================================================================
// cmx_vec_out.sv : output pass lanes and output buffer
// ============================================================================
module cmx_vec_out
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg = CmxVecCfgDefault
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      flush,
    // Only the opcode, the input format and the scale are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_vec_desc_t                                             cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                      slice_valid,
    // The row's element 0 and its statistics error serve the statistics
    // pass and the sequencer only.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_vec_slice_t                                            slice,
    input  logic                                                      stats_valid,
    input  cmx_vec_stats_t                                            stats,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                      stats_pop,
    output logic                                                      emit_allow,
    output logic                                                      gamma_rd_en,
    output logic            [$clog2(Cfg.param_channels/VecLanes)-1:0] gamma_rd_word,
    input  logic            [                           BeatBits-1:0] gamma_rd_data,
    output logic                                                      beta_rd_en,
    output logic            [$clog2(Cfg.param_channels/VecLanes)-1:0] beta_rd_word,
    input  logic            [                           BeatBits-1:0] beta_rd_data,
    output logic                                                      oslice_valid,
    input  logic                                                      oslice_ready,
    output cmx_vec_oslice_t                                           oslice
);

  localparam int unsigned Lanes = VecLanes;
  localparam int unsigned Depth = Cfg.out_depth;
  localparam int unsigned OccWidth = $clog2(Depth + 1);
  localparam int unsigned WordWidth = $clog2(Cfg.param_channels / VecLanes);
  localparam int unsigned ChannelBits = 16;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam int unsigned RemainingWidth = VecSliceIdxWidth + 6;

  // Stages of the shared track, counted from the lane input register
  localparam int unsigned GammaInStage = OutGammaStage - FpDecodeLatency;
  localparam int unsigned BetaInStage = OutBetaStage - FpDecodeLatency;
  localparam int unsigned GammaReadStage = GammaInStage - 1 - VecParamReadLatency;
  localparam int unsigned BetaReadStage = BetaInStage - 1 - VecParamReadLatency;
  localparam int unsigned LastStage = OutLaneLatency;

  localparam cmx_vf_t VfNegZero = '{sign: 1'b1, exp: '0, man: '0};

  // Per-slice fields that travel beside the lanes
  typedef struct packed {
    cmx_vec_slice_ctl_t   ctl;
    logic                 nan_row;
    logic                 empty_row;
    logic [Lanes-1:0]     kept;
    logic                 params;
    logic                 upper_half;
    logic [WordWidth-1:0] word;
  } track_t;

  // ==========================================================================
  // Command fields
  // ==========================================================================
  logic    softmax_q;
  logic    rmsnorm_q;
  logic    norm_q;
  logic    wide_q;
  cmx_vf_t scale_value;
  cmx_vf_t scale_q;

  // verilator lint_off UNUSEDSIGNAL
  logic    scale_nan;
  logic    scale_inf;
  logic    scale_subnormal;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      softmax_q <= 1'b0;
      rmsnorm_q <= 1'b0;
      norm_q    <= 1'b0;
      wide_q    <= 1'b0;
    end else begin
      softmax_q <= (cmd.opcode == VOP_SOFTMAX);
      rmsnorm_q <= (cmd.opcode == VOP_RMSNORM);
      norm_q    <= (cmd.opcode == VOP_LAYERNORM) || (cmd.opcode == VOP_RMSNORM);
      wide_q    <= (cmd.in_fmt == VFMT_FP32);
    end
  end

  // The scale is a normal FP32 value after validation and decodes exactly.
  cmx_fp_decode u_scale_decode (
      .clk            (clk),
      .fmt            (VFMT_FP32),
      .raw            (cmd.scale),
      .flush_subnormal(1'b0),
      .value          (scale_value),
      .is_nan         (scale_nan),
      .is_inf         (scale_inf),
      .is_subnormal   (scale_subnormal)
  );

  always_ff @(posedge clk) begin
    scale_q <= softmax_q ? scale_value : VfOne;
  end

  // ==========================================================================
  // Row statistics
  // ==========================================================================
  // The head of the statistics FIFO belongs to the row of the next first
  // slice. It is read there and held for the later slices of the row, and
  // popped with the last slice or the marker of the row.
  cmx_vec_stats_t held_stats_q;
  // verilator lint_off UNUSEDSIGNAL
  cmx_vec_stats_t row_stats;
  // verilator lint_on UNUSEDSIGNAL

  assign row_stats = slice.ctl.first ? stats : held_stats_q;
  assign stats_pop = slice_valid && slice.ctl.last;

  always_ff @(posedge clk) begin
    if (slice_valid && slice.ctl.first) held_stats_q <= stats;
  end

  // ==========================================================================
  // Element kinds
  // ==========================================================================
  // An element is kept below the row's kept length. A NaN row writes NaN at
  // every kept element. SOFTMAX writes zero at an element without weight and
  // at every element of a row without weight.
  logic [VecSliceIdxWidth+3:0] first_element;
  logic [  RemainingWidth-1:0] remaining;
  logic                        marker;
  logic                        empty_row;
  logic [           Lanes-1:0] kept;
  logic [           Lanes-1:0] force_zero;
  logic [           Lanes-1:0] force_nan;

  assign first_element = wide_q ? {1'b0, slice.ctl.slice, 3'b000} : {slice.ctl.slice, 4'b0000};
  assign remaining = RemainingWidth'(slice.ctl.elems) - RemainingWidth'(first_element);
  assign marker = slice.ctl.skip || slice.ctl.empty;
  assign empty_row = softmax_q && !row_stats.nan_row && (row_stats.empty || slice.ctl.empty) &&
      !slice.ctl.skip;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      kept[l] = !marker && !remaining[RemainingWidth-1] && (remaining > RemainingWidth'(l)) &&
          (!wide_q || l < HalfLanes);
      force_nan[l] = kept[l] && row_stats.nan_row;
      force_zero[l] = !kept[l] || (!row_stats.nan_row && softmax_q &&
          (row_stats.empty || slice.cls[l] != VCLS_NUM));
    end
  end

  // ==========================================================================
  // Lane input register
  // ==========================================================================
  logic    [  Lanes-1:0] lane_zero_q;
  logic    [  Lanes-1:0] lane_nan_q;
  cmx_vf_t [  Lanes-1:0] lane_x_q;
  logic    [LastStage:0] track_valid_q;
  track_t                track_q       [     LastStage+1];
  cmx_vf_t               offset_q      [OutOffsetStage+1];
  cmx_vf_t               factor_q      [OutFactorStage+1];
  track_t                track_in;

  always_comb begin
    track_in            = '0;
    track_in.ctl        = slice.ctl;
    track_in.nan_row    = row_stats.nan_row;
    track_in.empty_row  = empty_row;
    track_in.kept       = kept;
    track_in.params     = norm_q && !marker;
    track_in.upper_half = wide_q && slice.ctl.slice[0];
    track_in.word       = wide_q ? WordWidth'(slice.ctl.slice >> 1) : WordWidth'(slice.ctl.slice);
  end

  always_ff @(posedge clk) begin
    lane_x_q <= slice.value;
    lane_zero_q <= force_zero;
    lane_nan_q <= force_nan;
    track_q[0] <= track_in;
    offset_q[0] <= rmsnorm_q ? VfNegZero : '{
        sign: !row_stats.a.sign,
        exp: row_stats.a.exp,
        man: row_stats.a.man
    };
    factor_q[0] <= row_stats.b;
  end

  // ==========================================================================
  // Shared track
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
    end else if (flush) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[LastStage-1:0], slice_valid};
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 1; s <= LastStage; s++) track_q[s] <= track_q[s-1];
    for (int s = 1; s <= OutOffsetStage; s++) offset_q[s] <= offset_q[s-1];
    for (int s = 1; s <= OutFactorStage; s++) factor_q[s] <= factor_q[s-1];
  end

  // ==========================================================================
  // Parameter reads
  // ==========================================================================
  // Gamma and beta are read so that their words reach the lanes as the
  // multiply by gamma and the add of beta start. Each word is registered
  // once more here, where the FP32 slices pick their half of it.
  logic                              beta_used_q;
  logic [Lanes-1:0][ChannelBits-1:0] gamma_lane_q;
  logic [Lanes-1:0][ChannelBits-1:0] beta_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_used_q <= 1'b0;
    end else begin
      beta_used_q <= (cmd.opcode == VOP_LAYERNORM);
    end
  end

  assign gamma_rd_en = track_valid_q[GammaReadStage] && track_q[GammaReadStage].params;
  assign gamma_rd_word = track_q[GammaReadStage].word;
  assign beta_rd_en = track_valid_q[BetaReadStage] && track_q[BetaReadStage].params && beta_used_q;
  assign beta_rd_word = track_q[BetaReadStage].word;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (l < HalfLanes && track_q[GammaInStage-1].upper_half) begin
        gamma_lane_q[l] <= gamma_rd_data[(l+HalfLanes)*ChannelBits+:ChannelBits];
      end else begin
        gamma_lane_q[l] <= gamma_rd_data[l*ChannelBits+:ChannelBits];
      end
      if (l < HalfLanes && track_q[BetaInStage-1].upper_half) begin
        beta_lane_q[l] <= beta_rd_data[(l+HalfLanes)*ChannelBits+:ChannelBits];
      end else begin
        beta_lane_q[l] <= beta_rd_data[l*ChannelBits+:ChannelBits];
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  cmx_vf_t [Lanes-1:0] lane_result;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    cmx_vec_out_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .opcode    (cmd.opcode),
        .x         (lane_x_q[l]),
        .force_zero(lane_zero_q[l]),
        .force_nan (lane_nan_q[l]),
        .scale     (scale_q),
        .offset    (offset_q[OutOffsetStage]),
        .factor    (factor_q[OutFactorStage]),
        .gamma     (gamma_lane_q[l]),
        .beta      (beta_lane_q[l]),
        .result    (lane_result[l])
    );
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  logic                           buffer_push;
  logic                           buffer_push_ready;
  cmx_vec_oslice_t                buffer_in;
  // verilator lint_off UNUSEDSIGNAL
  logic                           buffer_empty;
  logic                           buffer_full;
  // verilator lint_on UNUSEDSIGNAL
  logic            [OccWidth-1:0] buffer_count;

  assign buffer_push = track_valid_q[LastStage];

  always_comb begin
    buffer_in           = '0;
    buffer_in.ctl       = track_q[LastStage].ctl;
    buffer_in.nan_row   = track_q[LastStage].nan_row;
    buffer_in.empty_row = track_q[LastStage].empty_row;
    buffer_in.valid     = track_q[LastStage].kept;
    buffer_in.value     = lane_result;
  end

  cmx_ram_fifo #(
      .data_t(cmx_vec_oslice_t),
      .Depth (Depth)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(buffer_push),
      .push_ready(buffer_push_ready),
      .push_data (buffer_in),
      .pop_valid (oslice_valid),
      .pop_ready (oslice_ready),
      .pop_data  (oslice),
      .empty     (buffer_empty),
      .full      (buffer_full),
      .count     (buffer_count)
  );

  // ==========================================================================
  // Credit
  // ==========================================================================
  // A slice holds a credit from its issue at unpack B until the writer pops
  // it, so the lanes and the buffer together never hold more than the buffer
  // depth and the lanes never stall.
  logic [OccWidth-1:0] held_q;
  logic [OccWidth-1:0] held_next;

  assign held_next = held_q + OccWidth'(slice_valid) - OccWidth'(oslice_valid && oslice_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      emit_allow <= 1'b0;
    end else if (flush) begin
      held_q     <= '0;
      emit_allow <= 1'b1;
    end else begin
      held_q     <= held_next;
      emit_allow <= (held_next < OccWidth'(Depth));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (Cfg.lanes == VecLanes)
    else $fatal(1, "cmx_vec_out: the lane count is fixed at %0d", VecLanes);

  initial
    assert (GammaReadStage >= 1 && BetaReadStage > GammaReadStage)
    else $fatal(1, "cmx_vec_out: parameter reads would start before the lane input");

  initial
    assert (Depth > LastStage + 1)
    else
      $fatal(
          1,
          "cmx_vec_out: a buffer of %0d slices cannot cover the %0d-cycle lanes",
          Depth,
          LastStage
      );

  assert property (@(posedge clk) disable iff (!rst_n) slice_valid |-> emit_allow)
  else $error("cmx_vec_out: slice issued without a credit");

  assert property (@(posedge clk) disable iff (!rst_n)
      slice_valid && slice.ctl.first |-> stats_valid)
  else $error("cmx_vec_out: row issued before its statistics");

  assert property (@(posedge clk) disable iff (!rst_n) held_q <= OccWidth'(Depth))
  else $error("cmx_vec_out: credits overrun");

  assert property (@(posedge clk) disable iff (!rst_n)
      held_q == OccWidth'(buffer_count) + OccWidth'($countones(
      track_valid_q
  )))
  else $error("cmx_vec_out: slice lost or duplicated between lanes and buffer");

  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> buffer_push_ready)
  else $error("cmx_vec_out: push into a full output buffer");

  assert property (@(posedge clk) disable iff (!rst_n) !(gamma_rd_en && $isunknown(gamma_rd_word)))
  else $error("cmx_vec_out: unknown gamma word");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !emit_allow && !oslice_valid)
  else $error("cmx_vec_out: credit or slice presented during reset");
`endif

endmodule
