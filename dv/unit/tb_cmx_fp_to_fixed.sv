// ============================================================================
// tb_cmx_fp_to_fixed.sv : accumulator term conversion against the C reference
// ============================================================================
module tb_cmx_fp_to_fixed;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpToFixedLatency;
  localparam int unsigned RandomCount = 400000;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  cmx_vf_t            v;
  logic signed [11:0] scale;
  logic signed [41:0] term;

  cmx_fp_to_fixed u_dut (
      .clk  (clk),
      .v    (v),
      .scale(scale),
      .term (term)
  );

  // ==========================================================================
  // Driver and checker
  // ==========================================================================
  typedef struct {
    bit      live;
    cmx_vf_t v;
    int      scale;
    longint  expected;
  } item_t;

  item_t in_flight[$];

  task automatic apply(cmx_vf_t x, int term_scale, bit live = 1'b1);
    item_t item;
    @(negedge clk);
    if (in_flight.size() == Latency) begin
      item = in_flight.pop_front();
      if (item.live) begin
        note_result(longint'(term) == item.expected, $sformatf(
                    "%s at scale %0d gave %0d, expected %0d",
                    vf_text(
                        item.v
                    ),
                    item.scale,
                    term,
                    item.expected
                    ));
      end
    end
    v = x;
    scale = 12'(term_scale);
    in_flight.push_back('{live, x, term_scale, cmx_fp_ref_to_fixed(64'(x), term_scale)});
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // The caller keeps |v| below 2^(scale + 1), so the exponent of v is drawn
  // at or below the scale: close to it for full-width terms, far below for
  // terms that vanish.
  int term_scale;
  int exponent;

  initial begin
    for (int n = 0; n < RandomCount; n++) begin
      term_scale = $urandom_range(1023, 0) - 511;
      exponent   = term_scale - (n % 2 == 0 ? $urandom_range(45, 0) : $urandom_range(700, 0));
      if (exponent > 511) exponent = 511;
      if (exponent < -510) begin
        apply(VfZero, term_scale);
        apply(vf_make(1, 0, 0), term_scale);
      end else begin
        apply(vf_make($urandom_range(1, 0), exponent + VfBias, man_pattern()), term_scale);
      end
    end

    // terms of 2^40, of 2^40 less one unit and of one unit
    apply(vf_make(0, VfBias, 0), 0);
    apply(vf_make(1, VfBias + 10, 0), 10);
    apply(vf_make(0, VfBias + 9, 'h7F_FFFF), 10);
    apply(vf_make(1, VfBias + 9, 'h7F_FFFF), 10);
    apply(vf_make(0, VfBias - 31, 0), 10);
    apply(vf_make(1, VfBias - 31, 'h7F_FFFF), 10);
    apply(vf_make(0, 1, 0), -470);
    apply(vf_make(0, 1022, 'h7F_FFFF), 512);

    repeat (Latency) apply(VfZero, 0, 1'b0);
    finish_report("tb_cmx_fp_to_fixed");
  end

endmodule
