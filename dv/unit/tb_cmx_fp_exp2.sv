// ============================================================================
// tb_cmx_fp_exp2.sv : internal float power of two against the C reference
// ============================================================================
module tb_cmx_fp_exp2;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpExp2Latency;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  cmx_vf_t operand;
  cmx_vf_t result;

  cmx_fp_exp2 u_dut (
      .clk   (clk),
      .d     (operand),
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
                    "exp2(%s) gave %s, expected %s",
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
    in_flight.push_back('{live, x, cmx_vf_t'(cmx_fp_ref_exp2(64'(x)))});
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  localparam int unsigned RandomCount = 300000;

  initial begin
    for (int i = 0; i < SpecialCount; i++) begin
      apply(vf_special(i));
    end

    // range limits: 512 and above overflow, below -510 underflows
    apply(vf_make(0, VfBias + 9, 0));
    apply(vf_make(0, VfBias + 8, 'h7F_FFFF));
    apply(vf_make(0, VfBias + 8, 'h7F_FFF0));
    apply(vf_make(1, VfBias + 8, 'h7F_0000));
    apply(vf_make(1, VfBias + 8, 'h7E_FFFF));
    apply(vf_make(1, VfBias + 8, 'h7F_0001));
    apply(vf_make(1, VfBias + 8, 'h7F_8000));
    apply(vf_make(1, VfBias + 9, 0));
    apply(vf_make(1, 1022, 'h7F_FFFF));

    // every integer power in range, and its neighbours
    for (int n = -511; n <= 512; n++) begin
      for (int unsigned ulps = 0; ulps < 3; ulps++) begin
        apply(vf_from_int(n, ulps));
      end
    end

    // arguments below one in magnitude, down to those that floor to -2^-30
    for (int n = 0; n < RandomCount; n++) begin
      apply(vf_make($urandom_range(1, 0), $urandom_range(VfBias - 1, VfBias - 40), man_pattern()));
    end

    // the whole range and past it
    for (int n = 0; n < RandomCount; n++) begin
      apply(vf_make($urandom_range(1, 0), $urandom_range(VfBias + 9, VfBias), man_pattern()));
    end

    // anything
    for (int n = 0; n < RandomCount / 4; n++) begin
      apply(cmx_vf_t'({$urandom(), $urandom()}));
    end

    repeat (Latency) apply(VfZero, 1'b0);
    finish_report("tb_cmx_fp_exp2", ErrExp2, 0.53);
  end

  // Integer n moved by a few units of its last place
  function automatic cmx_vf_t vf_from_int(int n, int unsigned ulps);
    int unsigned magnitude;
    int unsigned top;
    cmx_vf_t     value;
    if (n == 0) return VfZero;
    magnitude = n < 0 ? -n : n;
    top = $clog2(magnitude + 1) - 1;
    value = vf_make(n < 0, VfBias + top, (magnitude << (VfManWidth - top)) & 'h7F_FFFF);
    if (ulps == 1 && value.man != 'h7F_FFFF) value.man++;
    if (ulps == 2 && value.man != 0) value.man--;
    return value;
  endfunction

endmodule
