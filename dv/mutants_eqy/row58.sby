# ============================================================================
# row58.sby : cmx_vec_stats group maximum compare, miter with cut lanes
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS cmx_pkg.sv cmx_vec_pkg.sv cmx_fifo.sv cmx_fp_decode.sv cmx_fp_from_fixed.sv lane_cut.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
flatten
opt_merge -share_all
cutpoint -blackbox
opt -fast

[files]
cmx_pkg.sv gold/rtl/cmx_pkg.sv
cmx_vec_pkg.sv gold/rtl/cmx_vec_pkg.sv
cmx_fifo.sv gold/rtl/cmx_fifo.sv
cmx_fp_decode.sv gold/rtl/cmx_fp_decode.sv
cmx_fp_from_fixed.sv gold/rtl/cmx_fp_from_fixed.sv
gold.sv gold/rtl/cmx_vec_stats.sv
gate.sv gate/rtl/cmx_vec_stats.sv

[file lane_cut.sv]
(* blackbox *)
module cmx_vec_stats_lane
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg           = CmxVecCfgDefault,
    parameter int unsigned  ScaleIntWidth = 32
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             flush,
    input  logic                             softmax,
    input  logic                             layernorm,
    input  cmx_vf_t                          scale,
    input  logic                             in_valid,
    input  logic                             in_first,
    input  logic                             in_last,
    input  logic    [1:0]                    in_cls,
    input  cmx_vf_t                          in_value,
    input  cmx_vf_t                          in_x0,
    output logic                             kfin_valid,
    output logic    [1:0]                    kfin_took,
    output logic    [1:0][      VfWidth-1:0] kfin_key,
    output logic    [1:0][ScaleIntWidth-1:0] kfin_int,
    output logic    [1:0]                    kfin_exact,
    output logic                             afin_valid,
    output logic    [1:0][ LaneSumWidth-1:0] afin_sum
);
endmodule

[file miter.sv]
module miter
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           flush,
    input cmx_vec_desc_t  cmd,
    input logic           slice_valid,
    input cmx_vec_slice_t slice
);

  localparam int unsigned Lanes = VecLanes;
  localparam int unsigned Groups = Lanes / 4;
  localparam int unsigned TreeStages = $clog2(Lanes) + 1;

  // Delay line and row record depths of cmx_vec_stats
  localparam int unsigned SoftmaxKfin = FpMulLatency + FpCeilLatency + FpToFixedLatency + 2;
  localparam int unsigned SoftmaxAfin =
      SoftmaxKfin - 1 + FpAddLatency + FpExp2Latency + FpToFixedLatency + 2;
  localparam int unsigned NormKfin = FpAddLatency + FpMulLatency + 2;
  localparam int unsigned NormAfin = NormKfin - 1 + FpToFixedLatency + 2;
  localparam int unsigned SoftmaxRiseDelay = SoftmaxAfin - SoftmaxKfin - 3;
  localparam int unsigned NormRiseDelay = NormAfin - NormKfin - 3;
  localparam int unsigned RiseLine = (SoftmaxRiseDelay > NormRiseDelay) ? SoftmaxRiseDelay :
      NormRiseDelay;
  localparam int unsigned RowDepth = 1 + SoftmaxAfin + TreeStages + FpFromFixedLatency + 2;

  logic          gold_sums_valid;
  logic          gate_sums_valid;
  cmx_vec_sums_t gold_sums;
  cmx_vec_sums_t gate_sums;

  // ==========================================================================
  // Gold and gate on shared inputs
  // ==========================================================================
  cmx_vec_stats u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cmd        (cmd),
      .slice_valid(slice_valid),
      .slice      (slice),
      .sums_valid (gold_sums_valid),
      .sums       (gold_sums)
  );

  gate_cmx_vec_stats u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cmd        (cmd),
      .slice_valid(slice_valid),
      .slice      (slice),
      .sums_valid (gate_sums_valid),
      .sums       (gate_sums)
  );

  // ==========================================================================
  // Lane contract
  // ==========================================================================
  // The lanes are cut, so their outputs are free. Both copies see the same
  // lane outputs, because the lanes are identical and share every input.
  always_comb begin
    assume (u_gold.kfin_valid == u_gate.kfin_valid);
    assume (u_gold.kfin_took == u_gate.kfin_took);
    assume (u_gold.kfin_key == u_gate.kfin_key);
    assume (u_gold.kfin_int == u_gate.kfin_int);
    assume (u_gold.kfin_exact == u_gate.kfin_exact);
    assume (u_gold.afin_valid == u_gate.afin_valid);
    assume (u_gold.afin_sum == u_gate.afin_sum);
  end

  // With the row scales, two lanes that took a term and hold the same key
  // hold the same value and exact flag.
  always_comb begin
    if (u_gold.kfin_valid[0]) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int m = l + 1; m < Lanes; m++) begin
          if (u_gold.kfin_took[l][0] && u_gold.kfin_took[m][0] &&
              u_gold.kfin_key[l][0] == u_gold.kfin_key[m][0]) begin
            assume (u_gold.kfin_int[l][0] == u_gold.kfin_int[m][0]);
            assume (u_gold.kfin_exact[l][0] == u_gold.kfin_exact[m][0]);
          end
        end
      end
    end
  end

  // Lane sums come a fixed time after their scales, which the rise delay
  // line of cmx_vec_stats matches.
  always_comb assume (u_gold.drop || !u_gold.afin_valid[0] || u_gold.aligned_valid);

  // ==========================================================================
  // Start and check
  // ==========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  always_comb if (start_q) assume (!rst_n);

  always_comb begin
    assert (gold_sums_valid == gate_sums_valid);
    if (gold_sums_valid) assert (gold_sums == gate_sums);
  end

  // ==========================================================================
  // Inductive strengthening
  // ==========================================================================
  // Flops without a reset power up equal in both copies. Every flop outside
  // the first accumulator path stays equal. On that path a data flop is
  // equal while its stage holds a row.
`define SAME(name) \
    if (start_q) assume (u_gold.name == u_gate.name); \
    assert (u_gold.name == u_gate.name);

`define HELD(valid, name) \
    if (start_q) assume (u_gold.name == u_gate.name); \
    if (u_gold.valid) assert (u_gold.name == u_gate.name);

  // Control and row records
  always_comb begin
    `SAME(flush_q)
    `SAME(row_err_q)
    `SAME(row_nan_q)
    `SAME(u_rows.wr_ptr)
    `SAME(u_rows.rd_ptr)
    `SAME(u_rows.fill)
    assert (u_gold.u_rows.wr_ptr < RowDepth);
    assert (u_gold.u_rows.rd_ptr < RowDepth);
    assert (u_gold.u_rows.fill <= RowDepth);
    for (int i = 0; i < RowDepth; i++) begin
      `SAME(u_rows.mem[i])
    end
    `SAME(group_valid_q)
    `SAME(row_scale_valid_q)
    `SAME(line_valid_q)
    `SAME(tree_valid_q)
    `SAME(value_valid_q)
  end

  // Row scales. Group maxima with the same nonzero key agree, as the lanes
  // they came from do.
  always_comb begin
    `SAME(group_lane_first_q)
    `SAME(group_took_q)
    `HELD(group_valid_q, group_first_q)
    `SAME(row_lane_first_q)
    `SAME(row_took_q)
    `HELD(row_scale_valid_q, row_first_q)
    `SAME(row_second_q)
    for (int l = 0; l < Lanes; l++) begin
      `SAME(group_lane_second_q[l])
      `SAME(row_lane_second_q[l])
    end
    for (int g = 0; g < Groups; g++) begin
      `SAME(group_second_q[g])
      for (int h = g + 1; h < Groups; h++) begin
        if (u_gold.group_valid_q && u_gold.group_first_q[g].key != '0 &&
            u_gold.group_first_q[g].key == u_gold.group_first_q[h].key) begin
          assert (u_gold.group_first_q[g] == u_gold.group_first_q[h]);
        end
      end
    end
  end

  // Rise delay line
  always_comb begin
    for (int s = 0; s <= RiseLine; s++) begin
      `HELD(line_valid_q[s], first_line_q[s])
    end
    for (int s = 0; s <= NormRiseDelay; s++) begin
      `SAME(second_line_q[s])
    end
  end

  // Lane combine and conversion
  always_comb begin
    for (int s = 0; s < TreeStages; s++) begin
      `HELD(tree_valid_q[s], tree_any_q[s])
      `HELD(tree_valid_q[s], tree_key_q[s])
      `HELD(tree_valid_q[s], tree_scale_q[s][0])
      `SAME(tree_scale_q[s][1])
    end
    for (int s = 0; s < FpFromFixedLatency; s++) begin
      `HELD(value_valid_q[s], value_any_q[s])
      `HELD(value_valid_q[s], value_key_q[s])
    end
  end

  for (genvar s = 0; s < TreeStages; s++) begin : g_tree
    always_comb begin
      for (int n = 0; n < (Lanes >> s); n++) begin
        `HELD(tree_valid_q[s], g_tree[s].node_q[n][0])
        `SAME(g_tree[s].node_q[n][1])
      end
    end
  end

  // First accumulator value held, second always equal
  always_comb begin
    `HELD(value_valid_q[0], g_value[0].u_value.s1_magnitude)
    `HELD(value_valid_q[0], g_value[0].u_value.s1_sign)
    `HELD(value_valid_q[0], g_value[0].u_value.s1_exp)
    `HELD(value_valid_q[1], g_value[0].u_value.s2_sig)
    `HELD(value_valid_q[1], g_value[0].u_value.s2_round)
    `HELD(value_valid_q[1], g_value[0].u_value.s2_sticky)
    `HELD(value_valid_q[1], g_value[0].u_value.s2_exp)
    `HELD(value_valid_q[1], g_value[0].u_value.s2_sign)
    `HELD(value_valid_q[1], g_value[0].u_value.s2_zero)
    `HELD(value_valid_q[2], g_value[0].u_value.value)
    `SAME(g_value[1].u_value.s1_magnitude)
    `SAME(g_value[1].u_value.s1_sign)
    `SAME(g_value[1].u_value.s1_exp)
    `SAME(g_value[1].u_value.s2_sig)
    `SAME(g_value[1].u_value.s2_round)
    `SAME(g_value[1].u_value.s2_sticky)
    `SAME(g_value[1].u_value.s2_exp)
    `SAME(g_value[1].u_value.s2_sign)
    `SAME(g_value[1].u_value.s2_zero)
    `SAME(g_value[1].u_value.value)
  end

endmodule
