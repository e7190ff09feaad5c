// ============================================================================
// tb_cmx_fp_rsqrt.sv : internal float reciprocal square root against the C reference
// ============================================================================
module tb_cmx_fp_rsqrt;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpRsqrtLatency;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  cmx_vf_t operand;
  cmx_vf_t result;

  cmx_fp_rsqrt u_dut (
      .clk   (clk),
      .v     (operand),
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
                    "rsqrt(%s) gave %s, expected %s",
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
    in_flight.push_back('{live, x, cmx_vf_t'(cmx_fp_ref_rsqrt(64'(x)))});
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Every pattern of the top 19 fraction bits at both exponent parities;
  // +exhaustive runs every fraction instead.
  int unsigned step;
  int unsigned low;

  initial begin
    for (int i = 0; i < SpecialCount; i++) begin
      apply(vf_special(i));
    end

    // negative values give NaN
    for (int n = 0; n < 1000; n++) begin
      apply(vf_make(1, $urandom_range(1022, 1), man_pattern()));
    end

    // the exponent range limits
    for (int unsigned man = 0; man < 64; man++) begin
      apply(vf_make(0, 1022 - man % 2, man_pattern()));
      apply(vf_make(0, 1 + man % 2, man_pattern()));
    end

    step = $test$plusargs("exhaustive") ? 1 : 16;
    for (int unsigned man = 0; man < (1 << VfManWidth); man += step) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        low = step == 1 ? 0 : (man / step) % 4 == 0 ? 0 : (man / step) % 4 == 1 ? 15 :
            $urandom_range(15, 0);
        apply(vf_make(0, 2 * $urandom_range(510, 1) - parity, man + low));
      end
    end

    repeat (Latency) apply(VfZero, 1'b0);
    finish_report("tb_cmx_fp_rsqrt", ErrRsqrt, 0.51);
  end

endmodule
