// ============================================================================
// fv_vec_out.sv : output buffer credit proof harness
// ============================================================================
module fv_vec_out
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           flush,
    input cmx_vec_desc_t  cmd,
    input logic           cmd_start,
    input logic           tag_valid,
    input cmx_vec_tag_t   tag,
    input logic           beat_valid,
    input cmx_rd_rsp_t    beat,
    input logic           stats_valid,
    input cmx_vec_stats_t stats,
    input logic           oslice_ready
);

  localparam cmx_vec_cfg_t Cfg = CmxVecCfgDefault;
  localparam int unsigned Depth = Cfg.out_depth;
  localparam int unsigned ParamWordWidth = $clog2(Cfg.param_channels / VecLanes);
  localparam int unsigned CountWidth = 8;

  typedef logic [CountWidth-1:0] count_t;

  // ==========================================================================
  // Unpack B and the output path
  // ==========================================================================
  // Slice values and the parameter words do not reach the credits, so the
  // decoders, lanes and buffer data drop out of the proof.
  logic                                  tag_ready;
  logic                                  beat_ready;
  logic                                  emit_allow;
  logic                                  slice_valid;
  cmx_vec_slice_t                        slice;
  logic                                  param_valid;
  logic            [VecBeatIdxWidth-1:0] param_word;
  logic            [       BeatBits-1:0] param_data;
  logic                                  param_err;
  logic            [               31:0] nan_count;
  logic            [               31:0] subnormal_count;
  logic                                  nan_zeroed;
  logic                                  stats_pop;
  logic                                  gamma_rd_en;
  logic            [ ParamWordWidth-1:0] gamma_rd_word;
  logic                                  beta_rd_en;
  logic            [ ParamWordWidth-1:0] beta_rd_word;
  logic                                  oslice_valid;
  cmx_vec_oslice_t                       oslice;

  cmx_vec_unpack #(
      .Cfg  (Cfg),
      .rsp_t(cmx_rd_rsp_t),
      .Count(1'b0)
  ) u_unpack (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cmd            (cmd),
      .cmd_start      (cmd_start),
      .tag_valid      (tag_valid),
      .tag_ready      (tag_ready),
      .tag            (tag),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat           (beat),
      .emit_allow     (emit_allow),
      .slice_valid    (slice_valid),
      .slice          (slice),
      .param_valid    (param_valid),
      .param_word     (param_word),
      .param_data     (param_data),
      .param_err      (param_err),
      .nan_count      (nan_count),
      .subnormal_count(subnormal_count),
      .nan_zeroed     (nan_zeroed)
  );

  cmx_vec_out #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cmd          (cmd),
      .slice_valid  (slice_valid),
      .slice        (slice),
      .stats_valid  (stats_valid),
      .stats        (stats),
      .stats_pop    (stats_pop),
      .emit_allow   (emit_allow),
      .gamma_rd_en  (gamma_rd_en),
      .gamma_rd_word(gamma_rd_word),
      .gamma_rd_data('0),
      .beta_rd_en   (beta_rd_en),
      .beta_rd_word (beta_rd_word),
      .beta_rd_data ('0),
      .oslice_valid (oslice_valid),
      .oslice_ready (oslice_ready),
      .oslice       (oslice)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Tags, beats, the writer and the flush are free. A flush can come in any
  // cycle, which covers the abort flush at any point of a command.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // ==========================================================================
  // Reference count
  // ==========================================================================
  // Slices issued by unpack B and not yet taken by the writer
  count_t slices_held;
  logic   slice_taken;
  logic   flushed_q;

  assign slice_taken = oslice_valid && oslice_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slices_held <= '0;
      flushed_q   <= 1'b0;
    end else if (flush) begin
      slices_held <= '0;
      flushed_q   <= 1'b1;
    end else begin
      slices_held <= slices_held + count_t'(slice_valid) - count_t'(slice_taken);
      flushed_q   <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Issue only with a credit, so at most Depth slices are held
  assert property (@(posedge clk) !rst_n || !slice_valid || slices_held < count_t'(Depth));
  assert property (@(posedge clk) !rst_n || slices_held <= count_t'(Depth));

  // The buffer takes every lane result, and the writer sees no slice that
  // was not issued
  assert property (@(posedge clk) !rst_n || !u_dut.buffer_push || u_dut.buffer_push_ready);
  assert property (@(posedge clk) !rst_n || !oslice_valid || slices_held != '0);

  // The credit count is exactly the slices held, so no credit leaks
  assert property (@(posedge clk) !rst_n || count_t'(u_dut.held_q) == slices_held);

  // A flush returns every credit and leaves no slice behind
  assert property (@(posedge clk) !rst_n || !flushed_q ||
                   (u_dut.held_q == '0 && emit_allow && !oslice_valid));

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The credits are the slices in the lanes plus the buffer fill, a credit
  // is offered only below the depth, and the buffer's RAM and output stage
  // add up to its fill.
  count_t in_lanes;

  always_comb begin
    in_lanes = '0;
    for (int s = 0; s <= OutLaneLatency; s++) in_lanes += count_t'(u_dut.track_valid_q[s]);
  end

  always_comb begin
    if (rst_n) begin
      assert (count_t'(u_dut.held_q) == count_t'(u_dut.buffer_count) + in_lanes);
      assert (!emit_allow || u_dut.held_q < Depth);
      assert (u_dut.u_buffer.fill == u_dut.u_buffer.ram_fill +
              u_dut.u_buffer.read_pending + u_dut.u_buffer.stage_fill);
      assert (u_dut.u_buffer.stage_fill + u_dut.u_buffer.read_pending <= 2);
      assert (u_dut.u_buffer.ram_fill <= Depth);
    end
  end

endmodule
