// ============================================================================
// tb_cmx_fp_ceil.sv : internal float ceiling against the C reference
// ============================================================================
module tb_cmx_fp_ceil;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpCeilLatency;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  cmx_vf_t operand;
  cmx_vf_t result;

  cmx_fp_ceil u_dut (
      .clk   (clk),
      .t     (operand),
      .result(result)
  );

  // ==========================================================================
  // Driver and checker
  // ==========================================================================
  typedef struct {
    bit      live;
    cmx_vf_t operand;
    cmx_vf_t expected;
  } item_t;

  item_t in_flight[$];

  task automatic apply(cmx_vf_t x, bit live = 1'b1);
    item_t item;
    @(negedge clk);
    if (in_flight.size() == Latency) begin
      item = in_flight.pop_front();
      if (item.live) begin
        note_result(result == item.expected, $sformatf(
                    "ceil(%s) gave %s, expected %s",
                    vf_text(
                        item.operand
                    ),
                    vf_text(
                        result
                    ),
                    vf_text(
                        item.expected
                    )
                    ));
      end
    end
    operand = x;
    in_flight.push_back('{live, x, cmx_vf_t'(cmx_fp_ref_ceil(64'(x)))});
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  localparam int unsigned RandomCount = 200000;

  initial begin
    for (int i = 0; i < SpecialCount; i++) begin
      apply(vf_special(i));
    end

    // exponents -1 to 24 hold every position of the binary point
    for (int n = 0; n < RandomCount; n++) begin
      apply(vf_make($urandom_range(1, 0), $urandom_range(VfBias + 24, VfBias - 2), man_pattern()));
    end

    // fractions that carry into the next binade, and exact integers
    for (int unsigned top = 0; top < VfManWidth; top++) begin
      apply(vf_make(0, VfBias + top, 'h7F_FFFF));
      apply(vf_make(1, VfBias + top, 'h7F_FFFF));
      apply(vf_make(0, VfBias + top, ('h7F_FFFF << (VfManWidth - top)) & 'h7F_FFFF));
      apply(vf_make(1, VfBias + top, ('h7F_FFFF << (VfManWidth - top)) & 'h7F_FFFF));
    end

    // anything
    for (int n = 0; n < RandomCount; n++) begin
      apply(cmx_vf_t'({$urandom(), $urandom()}));
    end

    repeat (Latency) apply(VfZero, 1'b0);
    finish_report("tb_cmx_fp_ceil");
  end

endmodule
