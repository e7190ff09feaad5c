// ============================================================================
// tb_cmx_fp_encode.sv : output encode against the C reference
// ============================================================================
module tb_cmx_fp_encode;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpEncodeLatency;
  localparam int unsigned RandomCount = 200000;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic    [ 1:0] fmt;
  cmx_vf_t        value;
  logic    [31:0] raw;
  logic           saturated;

  cmx_fp_encode u_dut (
      .clk      (clk),
      .fmt      (fmt),
      .value    (value),
      .raw      (raw),
      .saturated(saturated)
  );

  // ==========================================================================
  // Driver and checker
  // ==========================================================================
  typedef struct {
    bit          live;
    int unsigned fmt;
    cmx_vf_t     value;
    int unsigned raw;
    bit          saturated;
  } item_t;

  item_t in_flight[$];

  task automatic apply(int unsigned code_fmt, cmx_vf_t x, bit live = 1'b1);
    item_t item;
    int    ref_saturated;
    @(negedge clk);
    if (in_flight.size() == Latency) begin
      item = in_flight.pop_front();
      if (item.live) begin
        note_result({raw, saturated} == {item.raw, item.saturated}, $sformatf(
                    "format %0d of %s gave %h sat %0d, expected %h sat %0d",
                    item.fmt,
                    vf_text(
                        item.value
                    ),
                    raw,
                    saturated,
                    item.raw,
                    item.saturated
                    ));
      end
    end
    fmt = 2'(code_fmt);
    value = x;
    item.live = live;
    item.fmt = code_fmt;
    item.value = x;
    item.raw = cmx_fp_ref_encode(code_fmt, 64'(x), ref_saturated);
    item.saturated = ref_saturated != 0;
    in_flight.push_back(item);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Exponent windows that hold each format's subnormal, normal and
  // saturating ranges
  function automatic int unsigned window_exp(int unsigned code_fmt);
    if (code_fmt == VFMT_E4M3) return $urandom_range(VfBias + 10, VfBias - 12);
    unique case ($urandom_range(
        2, 0
    ))
      0: return $urandom_range(VfBias - 124, VfBias - 152);
      1: return $urandom_range(VfBias + 129, VfBias + 125);
      default: return $urandom_range(VfBias + 129, VfBias - 152);
    endcase
  endfunction

  initial begin
    // every internal value that BF16 holds exactly, to each format
    for (int unsigned code_fmt = 0; code_fmt < 3; code_fmt++) begin
      for (int unsigned sign = 0; sign < 2; sign++) begin
        for (int unsigned exponent = 0; exponent < 1024; exponent++) begin
          for (int unsigned top = 0; top < 128; top++) begin
            apply(code_fmt, vf_make(sign[0], exponent, top << 16));
          end
        end
      end
    end

    // full significands around the subnormal, rounding and saturation limits
    for (int n = 0; n < RandomCount; n++) begin
      for (int unsigned code_fmt = 0; code_fmt < 3; code_fmt++) begin
        apply(code_fmt, vf_make($urandom_range(1, 0), window_exp(code_fmt), man_pattern()));
      end
    end

    // noncanonical zeros and NaNs
    for (int unsigned code_fmt = 0; code_fmt < 3; code_fmt++) begin
      for (int i = 0; i < SpecialCount; i++) begin
        apply(code_fmt, vf_special(i));
      end
    end

    repeat (Latency) apply(VFMT_FP32, VfZero, 1'b0);
    finish_report("tb_cmx_fp_encode");
  end

endmodule
