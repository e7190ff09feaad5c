// ============================================================================
// tb_cmx_fp_from_fixed.sv : row sum conversion against the C reference
// ============================================================================
module tb_cmx_fp_from_fixed;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpFromFixedLatency;
  localparam int unsigned RandomCount = 400000;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic signed [RowSumWidth-1:0] sum;
  logic signed [           11:0] scale;
  cmx_vf_t                       value;

  cmx_fp_from_fixed u_dut (
      .clk  (clk),
      .sum  (sum),
      .scale(scale),
      .value(value)
  );

  // ==========================================================================
  // Driver and checker
  // ==========================================================================
  typedef struct {
    bit      live;
    longint  sum;
    int      scale;
    cmx_vf_t expected;
  } item_t;

  item_t in_flight[$];

  task automatic apply(longint row_sum, int sum_scale, bit live = 1'b1);
    item_t item;
    @(negedge clk);
    if (in_flight.size() == Latency) begin
      item = in_flight.pop_front();
      if (item.live) begin
        note_result(value == item.expected, $sformatf(
                    "%0d at scale %0d gave %s, expected %s",
                    item.sum,
                    item.scale,
                    vf_text(
                        value
                    ),
                    vf_text(
                        item.expected
                    )
                    ));
      end
    end
    sum   = RowSumWidth'(row_sum);
    scale = 12'(sum_scale);
    in_flight.push_back('{live, row_sum, sum_scale,
                        cmx_vf_t'(cmx_fp_ref_from_fixed(row_sum, sum_scale))});
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  localparam longint SumMin = -(64'sd1 <<< (RowSumWidth - 1));
  localparam longint SumMax = (64'sd1 <<< (RowSumWidth - 1)) - 1;

  longint magnitude;
  int     width;

  initial begin
    // sums of every width and sign, at scales across the range and past it
    for (int n = 0; n < RandomCount; n++) begin
      width = $urandom_range(RowSumWidth - 1, 1);
      magnitude = longint'({$urandom(), $urandom()}) & ((64'sd1 <<< width) - 1);
      if (n % 4 == 0) magnitude = ((64'sd1 <<< width) - 1) >> $urandom_range(3, 0);
      apply(n % 2 == 0 ? magnitude : -magnitude, n % 8 == 0 ? $urandom_range(4095, 0
            ) - 2048 : $urandom_range(1100, 0) - 550);
    end

    // limits of the sum and of the float range
    apply(0, 0);
    apply(0, -2048);
    apply(SumMin, 0);
    apply(SumMax, 0);
    apply(SumMin, 452);
    apply(SumMax, 452);
    apply(1, -470);
    apply(-1, -471);
    apply(3, -472);
    apply(1, 551);
    apply(SumMax, 2047);
    apply(SumMin, -2048);

    repeat (Latency) apply(0, 0, 1'b0);
    finish_report("tb_cmx_fp_from_fixed");
  end

endmodule
