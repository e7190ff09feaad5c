// ============================================================================
// tb_cmx_fp_add.sv : internal float add against the C reference
// ============================================================================
module tb_cmx_fp_add;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpAddLatency;
  localparam int unsigned RandomCount = 400000;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  cmx_vf_t a;
  cmx_vf_t b;
  cmx_vf_t sum;

  cmx_fp_add u_dut (
      .clk(clk),
      .a  (a),
      .b  (b),
      .sum(sum)
  );

  // ==========================================================================
  // Driver and checker
  // ==========================================================================
  typedef struct {
    bit      live;
    cmx_vf_t a;
    cmx_vf_t b;
    cmx_vf_t expected;
  } item_t;

  item_t in_flight[$];

  // One operand pair per cycle; the result of the pair driven Latency
  // cycles earlier is checked first
  task automatic apply(cmx_vf_t x, cmx_vf_t y, bit live = 1'b1);
    item_t item;
    @(negedge clk);
    if (in_flight.size() == Latency) begin
      item = in_flight.pop_front();
      if (item.live) begin
        note_result(sum == item.expected, $sformatf(
                    "%s + %s gave %s, expected %s",
                    vf_text(
                        item.a
                    ),
                    vf_text(
                        item.b
                    ),
                    vf_text(
                        sum
                    ),
                    vf_text(
                        item.expected
                    )
                    ));
      end
    end
    a = x;
    b = y;
    in_flight.push_back('{live, x, y, cmx_vf_t'(cmx_fp_ref_add(64'(x), 64'(y)))});
  endtask

  task automatic apply_both(cmx_vf_t x, cmx_vf_t y);
    apply(x, y);
    apply(y, x);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  cmx_vf_t x;
  cmx_vf_t y;

  initial begin
    // every pair of special operands
    for (int i = 0; i < SpecialCount; i++) begin
      for (int j = 0; j < SpecialCount; j++) begin
        apply(vf_special(i), vf_special(j));
      end
    end

    // ties: 1 + 2^-24 and its neighbours, on both sides of an even significand
    for (int unsigned man = 0; man < 4; man++) begin
      for (int shift = 22; shift <= 27; shift++) begin
        apply_both(vf_make(0, VfBias, man), vf_make(0, VfBias - shift, man << 21));
        apply_both(vf_make(0, VfBias, man), vf_make(1, VfBias - shift, man << 21));
      end
    end

    // exact cancellation and near cancellation
    for (int n = 0; n < 20000; n++) begin
      x = vf_random(2, 1021);
      y = x;
      y.sign = !x.sign;
      if (n % 2 == 1) begin
        y.man = x.man ^ VfManWidth'(1 << $urandom_range(5, 0));
        y.exp = x.exp - VfExpWidth'($urandom_range(1, 0));
      end
      apply_both(x, y);
    end

    // range limits: sums that overflow, and differences below 2^-510
    for (int n = 0; n < 20000; n++) begin
      x = vf_make($urandom_range(1, 0), $urandom_range(1022, 1015), man_pattern());
      y = vf_make(x.sign ^ (n % 3 == 0), $urandom_range(1022, 1010), man_pattern());
      apply(x, y);
      x = vf_make($urandom_range(1, 0), $urandom_range(4, 1), man_pattern());
      y = vf_make(!x.sign, $urandom_range(4, 1), man_pattern());
      apply(x, y);
    end

    // close exponents with rounding-corner significands
    for (int n = 0; n < RandomCount; n++) begin
      x = vf_make($urandom_range(1, 0), $urandom_range(900, 100), man_pattern());
      y = vf_make($urandom_range(1, 0), int'(x.exp) - $urandom_range(30, 0), man_pattern());
      apply_both(x, y);
    end

    // anything
    for (int n = 0; n < RandomCount; n++) begin
      apply(cmx_vf_t'({$urandom(), $urandom()}), cmx_vf_t'({$urandom(), $urandom()}));
    end

    repeat (Latency) apply(VfZero, VfZero, 1'b0);
    finish_report("tb_cmx_fp_add", ErrAdd, 0.5);
  end

endmodule
