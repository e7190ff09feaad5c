// ============================================================================
// cmx_vec_stats.sv : statistics lanes and exact lane combine
// ============================================================================
module cmx_vec_stats
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg = CmxVecCfgDefault
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           flush,
    // Only the opcode and the scale are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_vec_desc_t  cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           slice_valid,
    input  cmx_vec_slice_t slice,
    output logic           sums_valid,
    output cmx_vec_sums_t  sums
);

  localparam int unsigned Lanes = VecLanes;
  localparam int unsigned Groups = Lanes / 4;
  localparam int unsigned ScaleIntWidth = 32;
  localparam int unsigned NormScaleWidth = 12;
  localparam int unsigned TreeLevels = $clog2(Lanes);

  // Lane timing, counted from the lane input register: the cycle at which
  // a row's final scales and its final sums leave a lane
  localparam int unsigned SoftmaxKfin = FpMulLatency + FpCeilLatency + FpToFixedLatency + 2;
  localparam int unsigned SoftmaxAfin =
      SoftmaxKfin - 1 + FpAddLatency + FpExp2Latency + FpToFixedLatency + 2;
  localparam int unsigned NormKfin = FpAddLatency + FpMulLatency + 2;
  localparam int unsigned NormAfin = NormKfin - 1 + FpToFixedLatency + 2;

  // Scale path: two stages of maximum, one of rises, then a delay to the sums
  localparam int unsigned ScaleStages = 3;
  localparam int unsigned SoftmaxRiseDelay = SoftmaxAfin - SoftmaxKfin - ScaleStages;
  localparam int unsigned NormRiseDelay = NormAfin - NormKfin - ScaleStages;
  localparam int unsigned RiseLine = (SoftmaxRiseDelay > NormRiseDelay) ? SoftmaxRiseDelay :
      NormRiseDelay;

  // Sum path: shift, adder tree, conversion, output register
  localparam int unsigned SumStages = 1 + TreeLevels + FpFromFixedLatency;
  localparam int unsigned StatsLatency = 1 + SoftmaxAfin + SumStages;
  localparam int unsigned RowDepth = StatsLatency + 2;

  typedef struct packed {
    logic [VfWidth-1:0]       key;
    logic [ScaleIntWidth-1:0] value;
    logic                     exact;
  } scale_t;

  // Per-row data waiting for the sums
  typedef struct packed {
    logic [VecRowWidth-1:0] row;
    logic                   err;
    logic                   nan_row;
    logic                   cmd_last;
    cmx_vf_t                x0;
  } row_info_t;

  // Row scales and lane rises of the first accumulator
  typedef struct packed {
    logic                            any;
    logic [VfWidth-1:0]              key;
    logic [NormScaleWidth-1:0]       scale;
    logic [Lanes-1:0]                took;
    logic [Lanes-1:0][RiseWidth-1:0] rise;
  } rise_first_t;

  // Row scale and lane rises of the second accumulator, norms only
  typedef struct packed {
    logic [NormScaleWidth-1:0]       scale;
    logic [Lanes-1:0]                took;
    logic [Lanes-1:0][RiseWidth-1:0] rise;
  } rise_second_t;

  function automatic cmx_vf_t key_float(input logic [VfWidth-1:0] key);
    return key[VfWidth-1] ? cmx_vf_t'({1'b0, key[VfWidth-2:0]}) :
        cmx_vf_t'({1'b1, ~key[VfWidth-2:0]});
  endfunction

  // min(high - low, 63) for scales with high >= low
  function automatic logic [RiseWidth-1:0] rise_of(input scale_t high, input scale_t low);
    logic [ScaleIntWidth-1:0] gap;
    gap = high.value - low.value;
    if (high.key == low.key) return '0;
    if (!high.exact || !low.exact || gap >= ScaleIntWidth'(RiseMax)) return RiseWidth'(RiseMax);
    return gap[RiseWidth-1:0];
  endfunction

  // Largest of four from six compares made in parallel, so that a stage
  // holds one compare and a select
  function automatic scale_t scale_max4(input scale_t in0, input scale_t in1, input scale_t in2,
                                        input scale_t in3);
    logic ge01, ge02, ge03, ge12, ge13, ge23;
    ge01 = in0.key >= in1.key;
    ge02 = in0.key >= in2.key;
    ge03 = in0.key >= in3.key;
    ge12 = in1.key >= in2.key;
    ge13 = in1.key >= in3.key;
    ge23 = in2.key >= in3.key;
    if (ge01 && ge02 && ge03) return in0;
    if (!ge01 && ge12 && ge13) return in1;
    if (!ge02 && !ge12 && ge23) return in2;
    return in3;
  endfunction

  function automatic logic signed [NormScaleWidth-1:0] norm_max4(
      input logic signed [NormScaleWidth-1:0] in0, input logic signed [NormScaleWidth-1:0] in1,
      input logic signed [NormScaleWidth-1:0] in2, input logic signed [NormScaleWidth-1:0] in3);
    logic ge01, ge02, ge03, ge12, ge13, ge23;
    ge01 = in0 >= in1;
    ge02 = in0 >= in2;
    ge03 = in0 >= in3;
    ge12 = in1 >= in2;
    ge13 = in1 >= in3;
    ge23 = in2 >= in3;
    if (ge01 && ge02 && ge03) return in0;
    if (!ge01 && ge12 && ge13) return in1;
    if (!ge02 && !ge12 && ge23) return in2;
    return in3;
  endfunction

  // ==========================================================================
  // Command fields
  // ==========================================================================
  logic    softmax;
  logic    layernorm;
  cmx_vf_t scale_value;
  logic    flush_q;
  logic    drop;

  // Decoder flags are not needed: validation admits only normal scales
  // verilator lint_off UNUSEDSIGNAL
  logic    scale_nan;
  logic    scale_inf;
  logic    scale_subnormal;
  // verilator lint_on UNUSEDSIGNAL

  assign softmax   = cmd.opcode == VOP_SOFTMAX;
  assign layernorm = cmd.opcode == VOP_LAYERNORM;

  cmx_fp_decode u_scale (
      .clk            (clk),
      .fmt            (VFMT_FP32),
      .raw            (cmd.scale),
      .flush_subnormal(1'b0),
      .value          (scale_value),
      .is_nan         (scale_nan),
      .is_inf         (scale_inf),
      .is_subnormal   (scale_subnormal)
  );

  // Lanes see the flush a cycle late, so their outputs are dropped for two
  // cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= flush;
  end

  assign drop = flush || flush_q;

  // ==========================================================================
  // Lanes
  // ==========================================================================
  logic [Lanes-1:0]                         kfin_valid;
  logic [Lanes-1:0][1:0]                    kfin_took;
  logic [Lanes-1:0][1:0][      VfWidth-1:0] kfin_key;
  logic [Lanes-1:0][1:0][ScaleIntWidth-1:0] kfin_int;
  logic [Lanes-1:0][1:0]                    kfin_exact;
  logic [Lanes-1:0]                         afin_valid;
  logic [Lanes-1:0][1:0][ LaneSumWidth-1:0] afin_sum;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    cmx_vec_stats_lane #(
        .Cfg          (Cfg),
        .ScaleIntWidth(ScaleIntWidth)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .softmax   (softmax),
        .layernorm (layernorm),
        .scale     (scale_value),
        .in_valid  (slice_valid),
        .in_first  (slice.ctl.first),
        .in_last   (slice.ctl.last),
        .in_cls    (slice.cls[l]),
        .in_value  (slice.value[l]),
        .in_x0     (slice.x0),
        .kfin_valid(kfin_valid[l]),
        .kfin_took (kfin_took[l]),
        .kfin_key  (kfin_key[l]),
        .kfin_int  (kfin_int[l]),
        .kfin_exact(kfin_exact[l]),
        .afin_valid(afin_valid[l]),
        .afin_sum  (afin_sum[l])
    );
  end

  // ==========================================================================
  // Row flags
  // ==========================================================================
  logic      row_err_q;
  logic      row_nan_q;
  logic      slice_nan;
  logic      row_err;
  logic      row_nan;
  row_info_t row_in;
  row_info_t row_out;
  logic      row_pop;
  logic      row_push_ready;
  logic      row_out_valid;

  always_comb begin
    slice_nan = 1'b0;
    for (int l = 0; l < Lanes; l++) slice_nan = slice_nan || slice.cls[l] == VCLS_NAN;
  end

  assign row_err = (!slice.ctl.first && row_err_q) || slice.ctl.err;
  assign row_nan = (!slice.ctl.first && row_nan_q) || slice_nan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_err_q <= 1'b0;
      row_nan_q <= 1'b0;
    end else if (flush) begin
      row_err_q <= 1'b0;
      row_nan_q <= 1'b0;
    end else if (slice_valid) begin
      row_err_q <= row_err;
      row_nan_q <= row_nan;
    end
  end

  assign row_in = '{
          row: slice.ctl.row,
          err: row_err,
          nan_row: row_nan,
          cmd_last: slice.ctl.cmd_last,
          x0: slice.x0
      };

  cmx_fifo #(
      .data_t(row_info_t),
      .Depth (RowDepth)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(slice_valid && slice.ctl.last && !flush),
      .push_ready(row_push_ready),
      .push_data (row_in),
      .pop_valid (row_out_valid),
      .pop_ready (row_pop),
      .pop_data  (row_out),
      // verilator lint_off PINCONNECTEMPTY
      .empty     (),
      .full      (),
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Row scales
  // ==========================================================================
  // K is the largest scale of the lanes that took a term. A lane without a
  // term has the smallest key and no rise.
  scale_t      [         Lanes-1:0] lane_first;
  logic signed [NormScaleWidth-1:0] lane_second[Lanes];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_first[l] = '{key: kfin_key[l][0], value: kfin_int[l][0], exact: kfin_exact[l][0]};
      if (!kfin_took[l][0]) lane_first[l].key = '0;
      lane_second[l] = kfin_took[l][1] ? NormScaleWidth'(kfin_int[l][1]) :
          {1'b1, {(NormScaleWidth - 1) {1'b0}}};
    end
  end

  // Stage 1: group maxima
  logic                                  group_valid_q;
  scale_t      [         Lanes-1:0]      group_lane_first_q;
  logic signed [NormScaleWidth-1:0]      group_lane_second_q[ Lanes];
  logic        [         Lanes-1:0][1:0] group_took_q;
  scale_t      [        Groups-1:0]      group_first_q;
  logic signed [NormScaleWidth-1:0]      group_second_q     [Groups];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_valid_q <= 1'b0;
    else if (drop) group_valid_q <= 1'b0;
    else group_valid_q <= kfin_valid[0];
  end

  always_ff @(posedge clk) begin
    group_lane_first_q <= lane_first;
    group_took_q       <= kfin_took;
    for (int l = 0; l < Lanes; l++) group_lane_second_q[l] <= lane_second[l];
    for (int g = 0; g < Groups; g++) begin
      group_first_q[g] <= scale_max4(
          lane_first[4*g], lane_first[4*g+1], lane_first[4*g+2], lane_first[4*g+3]
      );
      group_second_q[g] <= norm_max4(
          lane_second[4*g], lane_second[4*g+1], lane_second[4*g+2], lane_second[4*g+3]
      );
    end
  end

  // Stage 2: row maxima
  logic                                  row_scale_valid_q;
  scale_t      [         Lanes-1:0]      row_lane_first_q;
  logic signed [NormScaleWidth-1:0]      row_lane_second_q [Lanes];
  logic        [         Lanes-1:0][1:0] row_took_q;
  scale_t                                row_first_q;
  logic signed [NormScaleWidth-1:0]      row_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_scale_valid_q <= 1'b0;
    else if (flush) row_scale_valid_q <= 1'b0;
    else row_scale_valid_q <= group_valid_q;
  end

  always_ff @(posedge clk) begin
    row_lane_first_q <= group_lane_first_q;
    row_took_q       <= group_took_q;
    for (int l = 0; l < Lanes; l++) row_lane_second_q[l] <= group_lane_second_q[l];
    row_first_q <= scale_max4(
        group_first_q[0], group_first_q[1], group_first_q[2], group_first_q[3]
    );
    row_second_q <= norm_max4(
        group_second_q[0], group_second_q[1], group_second_q[2], group_second_q[3]
    );
  end

  // Stage 3: lane rises
  rise_first_t  rise_first;
  rise_second_t rise_second;

  always_comb begin
    rise_first        = '0;
    rise_first.key    = row_first_q.key;
    rise_first.scale  = NormScaleWidth'(row_first_q.value);
    rise_second       = '0;
    rise_second.scale = row_second_q;
    for (int l = 0; l < Lanes; l++) begin
      logic [ScaleIntWidth-1:0] gap;
      rise_first.took[l] = row_took_q[l][0];
      rise_first.rise[l] = rise_of(row_first_q, row_lane_first_q[l]);
      rise_second.took[l] = row_took_q[l][1];
      gap = ScaleIntWidth'(row_second_q) - ScaleIntWidth'(row_lane_second_q[l]);
      rise_second.rise[l] = (gap >= ScaleIntWidth'(RiseMax)) ? RiseWidth'(RiseMax) :
          gap[RiseWidth-1:0];
    end
    rise_first.any = |rise_first.took;
  end

  // --------------------------------------------------------------------------
  // Rise delay to the lane sums
  // --------------------------------------------------------------------------
  logic         [RiseLine:0] line_valid_q;
  rise_first_t               first_line_q   [     RiseLine+1];
  rise_second_t              second_line_q  [NormRiseDelay+1];
  logic                      aligned_valid;
  rise_first_t               first_aligned;
  rise_second_t              second_aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else if (flush) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q[0] <= row_scale_valid_q;
      for (int s = 1; s <= RiseLine; s++) line_valid_q[s] <= line_valid_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    first_line_q[0]  <= rise_first;
    second_line_q[0] <= rise_second;
    for (int s = 1; s <= RiseLine; s++) first_line_q[s] <= first_line_q[s-1];
    for (int s = 1; s <= NormRiseDelay; s++) second_line_q[s] <= second_line_q[s-1];
  end

  assign aligned_valid  = line_valid_q[softmax?SoftmaxRiseDelay : NormRiseDelay];
  assign first_aligned  = first_line_q[softmax?SoftmaxRiseDelay : NormRiseDelay];
  assign second_aligned = second_line_q[NormRiseDelay];

  // ==========================================================================
  // Lane combine
  // ==========================================================================
  // Each lane is shifted to the row scale, then the lanes are added in pairs,
  // one level a cycle.
  localparam int unsigned TreeStages = TreeLevels + 1;

  logic                             sum_valid;
  logic        [    TreeStages-1:0] tree_valid_q;
  logic                             tree_any_q   [TreeStages];
  logic        [       VfWidth-1:0] tree_key_q   [TreeStages];
  logic signed [NormScaleWidth-1:0] tree_scale_q [TreeStages] [2];
  logic signed [   RowSumWidth-1:0] lane_wide    [     Lanes] [2];
  logic signed [   RowSumWidth-1:0] lane_shifted [     Lanes] [2];

  assign sum_valid = afin_valid[0] && !drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tree_valid_q <= '0;
    else if (flush) tree_valid_q <= '0;
    else tree_valid_q <= {tree_valid_q[TreeStages-2:0], sum_valid};
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_wide[l][0]    = RowSumWidth'($signed(afin_sum[l][0]));
      lane_wide[l][1]    = RowSumWidth'($signed(afin_sum[l][1]));
      lane_shifted[l][0] = lane_wide[l][0] >>> first_aligned.rise[l];
      lane_shifted[l][1] = lane_wide[l][1] >>> second_aligned.rise[l];
      if (!first_aligned.took[l]) lane_shifted[l][0] = '0;
      if (!second_aligned.took[l]) lane_shifted[l][1] = '0;
    end
  end

  always_ff @(posedge clk) begin
    tree_any_q[0]      <= first_aligned.any;
    tree_key_q[0]      <= first_aligned.key;
    tree_scale_q[0][0] <= softmax ? '0 : first_aligned.scale;
    tree_scale_q[0][1] <= second_aligned.scale;
    for (int s = 1; s < TreeStages; s++) begin
      tree_any_q[s]   <= tree_any_q[s-1];
      tree_key_q[s]   <= tree_key_q[s-1];
      tree_scale_q[s] <= tree_scale_q[s-1];
    end
  end

  for (genvar s = 0; s < TreeStages; s++) begin : g_tree
    logic signed [RowSumWidth-1:0] node_q[Lanes>>s][2];

    if (s == 0) begin : g_leaf
      always_ff @(posedge clk) node_q <= lane_shifted;
    end else begin : g_node
      always_ff @(posedge clk) begin
        for (int n = 0; n < (Lanes >> s); n++) begin
          for (int c = 0; c < 2; c++) begin
            node_q[n][c] <= g_tree[s-1].node_q[2*n][c] + g_tree[s-1].node_q[2*n+1][c];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row values
  // --------------------------------------------------------------------------
  cmx_vf_t row_value[2];

  for (genvar c = 0; c < 2; c++) begin : g_value
    cmx_fp_from_fixed u_value (
        .clk  (clk),
        .sum  (g_tree[TreeStages-1].node_q[0][c]),
        .scale(tree_scale_q[TreeStages-1][c]),
        .value(row_value[c])
    );
  end

  logic [FpFromFixedLatency-1:0] value_valid_q;
  logic                          value_any_q   [FpFromFixedLatency];
  logic [           VfWidth-1:0] value_key_q   [FpFromFixedLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) value_valid_q <= '0;
    else if (flush) value_valid_q <= '0;
    else value_valid_q <= {value_valid_q[FpFromFixedLatency-2:0], tree_valid_q[TreeStages-1]};
  end

  always_ff @(posedge clk) begin
    value_any_q[0] <= tree_any_q[TreeStages-1];
    value_key_q[0] <= tree_key_q[TreeStages-1];
    for (int s = 1; s < FpFromFixedLatency; s++) begin
      value_any_q[s] <= value_any_q[s-1];
      value_key_q[s] <= value_key_q[s-1];
    end
  end

  // ==========================================================================
  // Row sums
  // ==========================================================================
  logic values_ready;
  logic values_any;

  assign values_ready = value_valid_q[FpFromFixedLatency-1];
  assign values_any   = value_any_q[FpFromFixedLatency-1];
  assign row_pop      = values_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sums_valid <= 1'b0;
    else if (flush) sums_valid <= 1'b0;
    else sums_valid <= values_ready;
  end

  always_ff @(posedge clk) begin
    if (values_ready) begin
      sums.row <= row_out.row;
      sums.err <= row_out.err;
      sums.nan_row <= row_out.nan_row;
      sums.empty <= softmax && !values_any && !row_out.nan_row && !row_out.err;
      sums.cmd_last <= row_out.cmd_last;
      sums.k <= (softmax && values_any) ? key_float(value_key_q[FpFromFixedLatency-1]) : VfZero;
      sums.s1 <= row_value[0];
      sums.s2 <= row_value[1];
      sums.x0 <= row_out.x0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (Cfg.lanes == VecLanes && SoftmaxAfin >= SoftmaxKfin + ScaleStages &&
            NormAfin >= NormKfin + ScaleStages && FpFromFixedLatency >= 2)
    else $fatal(1, "cmx_vec_stats: lane timing does not fit the combine");

  for (genvar l = 1; l < Lanes; l++) begin : g_lockstep
    assert property (@(posedge clk) disable iff (!rst_n)
        kfin_valid[l] == kfin_valid[0] && afin_valid[l] == afin_valid[0])
    else $error("cmx_vec_stats: lane %0d out of step", l);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !drop && afin_valid[0] |-> aligned_valid)
  else $error("cmx_vec_stats: lane sums without their rises");

  assert property (@(posedge clk) disable iff (!rst_n) aligned_valid |-> afin_valid[0])
  else $error("cmx_vec_stats: rises without lane sums");

  assert property (@(posedge clk) disable iff (!rst_n)
      slice_valid && slice.ctl.last |-> row_push_ready)
  else $error("cmx_vec_stats: row record FIFO full");

  assert property (@(posedge clk) disable iff (!rst_n) row_pop |-> row_out_valid)
  else $error("cmx_vec_stats: row sums without a row record");

  // Rows leave in order, once each
  logic [VecRowWidth-1:0] next_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_row_q <= '0;
    else if (flush) next_row_q <= '0;
    else if (sums_valid) next_row_q <= sums.cmd_last ? '0 : sums.row + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |-> sums.row == next_row_q)
  else $error("cmx_vec_stats: row %0d out of order", sums.row);

  assert property (@(posedge clk) disable iff (!rst_n) slice_valid |-> !$isunknown(slice.ctl))
  else $error("cmx_vec_stats: unknown slice control");
`endif

endmodule
