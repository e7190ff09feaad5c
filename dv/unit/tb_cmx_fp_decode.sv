// ============================================================================
// tb_cmx_fp_decode.sv : input decode against the C reference
// ============================================================================
module tb_cmx_fp_decode;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  `include "tb_cmx_fp.svh"

  localparam int unsigned Latency = FpDecodeLatency;
  localparam int unsigned RandomCount = 400000;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic    [ 1:0] fmt;
  logic    [31:0] raw;
  logic           flush_subnormal;
  cmx_vf_t        value;
  logic           is_nan;
  logic           is_inf;
  logic           is_subnormal;

  cmx_fp_decode u_dut (
      .clk            (clk),
      .fmt            (fmt),
      .raw            (raw),
      .flush_subnormal(flush_subnormal),
      .value          (value),
      .is_nan         (is_nan),
      .is_inf         (is_inf),
      .is_subnormal   (is_subnormal)
  );

  // ==========================================================================
  // Driver and checker
  // ==========================================================================
  typedef struct {
    bit          live;
    int unsigned fmt;
    int unsigned raw;
    bit          flush;
    cmx_vf_t     value;
    bit          nan_class;
    bit          inf_class;
    bit          subnormal_class;
  } item_t;

  item_t in_flight[$];

  // Bits above the format's width are driven with noise, which the decode
  // must ignore
  task automatic apply(int unsigned code_fmt, int unsigned code, bit flush, bit live = 1'b1);
    item_t       item;
    int          ref_nan;
    int          ref_inf;
    int          ref_subnormal;
    int unsigned noisy;
    @(negedge clk);
    if (in_flight.size() == Latency) begin
      item = in_flight.pop_front();
      if (item.live) begin
        note_result(
            {value, is_nan, is_inf, is_subnormal} ==
                    {item.value, item.nan_class, item.inf_class, item.subnormal_class},
            $sformatf(
            "format %0d code %h flush %0d gave %s %0d%0d%0d, expected %s %0d%0d%0d",
            item.fmt,
            item.raw,
            item.flush,
            vf_text(
                value
            ),
            is_nan,
            is_inf,
            is_subnormal,
            vf_text(
                item.value
            ),
            item.nan_class,
            item.inf_class,
            item.subnormal_class
            ));
      end
    end
    unique case (code_fmt)
      VFMT_FP32: noisy = code;
      VFMT_BF16: noisy = {16'($urandom()), code[15:0]};
      default:   noisy = {24'($urandom()), code[7:0]};
    endcase
    fmt = 2'(code_fmt);
    raw = noisy;
    flush_subnormal = flush;
    item.live = live;
    item.fmt = code_fmt;
    item.raw = noisy;
    item.flush = flush;
    item.value =
        cmx_vf_t'(cmx_fp_ref_decode(code_fmt, noisy, flush, ref_nan, ref_inf, ref_subnormal));
    item.nan_class = ref_nan != 0;
    item.inf_class = ref_inf != 0;
    item.subnormal_class = ref_subnormal != 0;
    in_flight.push_back(item);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned code;

  initial begin
    // every BF16 and E4M3 code, flushed and kept
    for (int unsigned flush = 0; flush < 2; flush++) begin
      for (int unsigned value_code = 0; value_code < 65536; value_code++) begin
        apply(VFMT_BF16, value_code, flush[0]);
      end
      for (int unsigned value_code = 0; value_code < 256; value_code++) begin
        apply(VFMT_E4M3, value_code, flush[0]);
      end
    end

    // FP32 by class: zeros, subnormals, infinities and NaNs, then anything
    for (int n = 0; n < RandomCount; n++) begin
      code = $urandom();
      unique case (n % 4)
        0: code = code & 32'h807F_FFFF >> $urandom_range(23, 0);
        1: code = code | 32'h7F80_0000;
        2: code = code & (32'h807F_FFFF | 32'h7F80_0000);
        default: ;
      endcase
      apply(VFMT_FP32, code, $urandom_range(1, 0));
    end
    apply(VFMT_FP32, 32'h8000_0000, 1'b0);
    apply(VFMT_FP32, 32'h0000_0001, 1'b0);
    apply(VFMT_FP32, 32'h8000_0001, 1'b1);
    apply(VFMT_FP32, 32'h7F80_0000, 1'b0);
    apply(VFMT_FP32, 32'hFF80_0000, 1'b1);

    repeat (Latency) apply(VFMT_FP32, 0, 1'b0, 1'b0);
    finish_report("tb_cmx_fp_decode");
  end

endmodule
