// ============================================================================
// tb_cmx_fp_mul.sv : internal float multiply against the C reference
// ============================================================================
module tb_cmx_fp_mul;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpMulLatency;
  localparam int unsigned RandomCount = 400000;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  cmx_vf_t a;
  cmx_vf_t b;
  cmx_vf_t product;

  cmx_fp_mul u_dut (
      .clk    (clk),
      .a      (a),
      .b      (b),
      .product(product)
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

  task automatic apply(cmx_vf_t x, cmx_vf_t y, bit live = 1'b1);
    item_t item;
    @(negedge clk);
    if (in_flight.size() == Latency) begin
      item = in_flight.pop_front();
      if (item.live) begin
        note_result(product == item.expected, $sformatf(
                    "%s x %s gave %s, expected %s",
                    vf_text(
                        item.a
                    ),
                    vf_text(
                        item.b
                    ),
                    vf_text(
                        product
                    ),
                    vf_text(
                        item.expected
                    )
                    ));
      end
    end
    a = x;
    b = y;
    in_flight.push_back('{live, x, y, cmx_vf_t'(cmx_fp_ref_mul(64'(x), 64'(y)))});
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  cmx_vf_t x;
  cmx_vf_t y;
  int      sum_exp;

  initial begin
    // every pair of special operands, 0 x inf included
    for (int i = 0; i < SpecialCount; i++) begin
      for (int j = 0; j < SpecialCount; j++) begin
        apply(vf_special(i), vf_special(j));
      end
    end

    // products at the range limits: the biased exponent sum lands near 0
    // and near 1023, with and without a normalizing carry
    for (int n = 0; n < 40000; n++) begin
      x = vf_make($urandom_range(1, 0), $urandom_range(1022, 1), man_pattern());
      sum_exp = (n % 2 == 0 ? 1 : 1022) + VfBias + $urandom_range(4, 0) - 2 - int'(x.exp);
      if (sum_exp < 1) sum_exp = 1;
      if (sum_exp > 1022) sum_exp = 1022;
      y = vf_make($urandom_range(1, 0), sum_exp, man_pattern());
      apply(x, y);
    end

    // rounding corners in the ordinary range
    for (int n = 0; n < RandomCount; n++) begin
      x = vf_make($urandom_range(1, 0), $urandom_range(700, 300), man_pattern());
      y = vf_make($urandom_range(1, 0), $urandom_range(700, 300), man_pattern());
      apply(x, y);
    end

    // anything
    for (int n = 0; n < RandomCount; n++) begin
      apply(cmx_vf_t'({$urandom(), $urandom()}), cmx_vf_t'({$urandom(), $urandom()}));
    end

    repeat (Latency) apply(VfZero, VfZero, 1'b0);
    finish_report("tb_cmx_fp_mul", ErrMul, 0.5);
  end

endmodule
