// ============================================================================
// cmx_pe.sv : processing element with exact accumulator
// ============================================================================
module cmx_pe
  import cmx_pkg::*;
#(
    parameter cmx_pkg::cmx_cfg_t Cfg = cmx_pkg::CmxCfgDefault
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    // operands in
    input  logic          [              7:0] a_in,
    input  cmx_wf_flags_t                     flags_in,
    input  logic          [              7:0] b_in,
    // operands out
    output logic          [              7:0] a_out,
    output cmx_wf_flags_t                     flags_out,
    output logic          [              7:0] b_out,
    // shadow chain
    input  logic                              shift,
    input  logic          [Cfg.acc_width-1:0] shadow_in,
    input  logic                              shadow_nan_in,
    output logic          [Cfg.acc_width-1:0] shadow_out,
    output logic                              shadow_nan_out,
    output logic                              capture
);

  localparam int unsigned AccWidth = Cfg.acc_width;
  localparam int unsigned ProductWidth = 16;
  localparam int unsigned ShiftWidth = 5;

  // Largest E4M3 product is 225 x 2^28 in units of 2^-18, plus the sign
  localparam int unsigned TermWidth = 37;
  localparam logic signed [TermWidth-1:0] TermMax = TermWidth'(64'd225 << 28);

  // ==========================================================================
  // E4M3 decode
  // ==========================================================================
  function automatic logic [7:0] fp_signed_significand(input logic [7:0] value);
    logic [3:0] significand;
    significand = {value[6:3] != 4'd0, value[2:0]};
    return value[7] ? -{4'd0, significand} : {4'd0, significand};
  endfunction

  // Exponent less one, with a subnormal counted as exponent 1
  function automatic logic [3:0] fp_exponent_offset(input logic [3:0] exponent);
    return (exponent == 4'd0) ? 4'd0 : exponent - 4'd1;
  endfunction

  function automatic logic fp_is_nan(input logic [6:0] magnitude);
    return magnitude == 7'h7F;
  endfunction

  // ==========================================================================
  // Operand pass-through
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_out <= '0;
    end else if (flush) begin
      flags_out <= '0;
    end else begin
      flags_out <= flags_in;
    end
  end

  always_ff @(posedge clk) begin
    if (flags_in.valid) begin
      a_out <= a_in;
      b_out <= b_in;
    end
  end

  // ==========================================================================
  // Multiply stage
  // ==========================================================================
  logic        [ProductWidth-1:0] mul_product;
  logic        [  ShiftWidth-1:0] mul_shift;
  logic                           mul_nan;
  logic                           mul_valid;
  logic                           mul_first;
  logic                           mul_last;
  logic                           mul_fp;

  logic signed [             7:0] factor_a;
  logic signed [             7:0] factor_b;

  logic        [             3:0] offset_a;
  logic        [             3:0] offset_b;

  assign offset_a = fp_exponent_offset(a_in[6:3]);
  assign offset_b = fp_exponent_offset(b_in[6:3]);
  assign factor_a = flags_in.fp ? fp_signed_significand(a_in) : a_in;
  assign factor_b = flags_in.fp ? fp_signed_significand(b_in) : b_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
      mul_first <= 1'b0;
      mul_last  <= 1'b0;
    end else if (flush) begin
      mul_valid <= 1'b0;
      mul_first <= 1'b0;
      mul_last  <= 1'b0;
    end else begin
      mul_valid <= flags_in.valid;
      mul_first <= flags_in.valid && flags_in.first;
      mul_last  <= flags_in.valid && flags_in.last;
    end
  end

  always_ff @(posedge clk) begin
    if (flags_in.valid) begin
      mul_product <= ProductWidth'(factor_a * factor_b);
      mul_shift   <= ShiftWidth'(offset_a) + ShiftWidth'(offset_b);
      mul_nan     <= flags_in.fp && (fp_is_nan(a_in[6:0]) || fp_is_nan(b_in[6:0]));
      mul_fp      <= flags_in.fp;
    end
  end

  // ==========================================================================
  // Align stage
  // ==========================================================================
  logic signed [TermWidth-1:0] align_term;
  logic                        align_nan;
  logic                        align_valid;
  logic                        align_first;
  logic                        align_last;

  logic signed [TermWidth-1:0] int_term;
  logic signed [TermWidth-1:0] fp_term;

  // The E4M3 product is a signed 9-bit value, so a left shift of its
  // sign extension stays exact.
  assign int_term = TermWidth'($signed(mul_product));
  assign fp_term  = TermWidth'($signed(mul_product[8:0])) <<< mul_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid <= 1'b0;
      align_first <= 1'b0;
      align_last  <= 1'b0;
    end else if (flush) begin
      align_valid <= 1'b0;
      align_first <= 1'b0;
      align_last  <= 1'b0;
    end else begin
      align_valid <= mul_valid;
      align_first <= mul_first;
      align_last  <= mul_last;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid) begin
      align_term <= mul_fp ? fp_term : int_term;
      align_nan  <= mul_nan;
    end
  end

  // ==========================================================================
  // Accumulate stage
  // ==========================================================================
  logic [AccWidth-1:0] acc;
  logic                acc_nan;
  logic [AccWidth-1:0] addend;
  logic [AccWidth-1:0] sum;
  logic                sum_nan;

  assign addend  = align_first ? '0 : acc;
  assign sum     = addend + AccWidth'(align_term);
  assign sum_nan = align_nan || (acc_nan && !align_first);
  assign capture = align_valid && align_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_nan <= 1'b0;
    end else if (flush) begin
      acc_nan <= 1'b0;
    end else if (align_valid) begin
      acc_nan <= sum_nan;
    end
  end

  always_ff @(posedge clk) begin
    if (align_valid) acc <= sum;
  end

  // ==========================================================================
  // Shadow register
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (capture) begin
      shadow_out     <= sum;
      shadow_nan_out <= sum_nan;
    end else if (shift) begin
      shadow_out     <= shadow_in;
      shadow_nan_out <= shadow_nan_in;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (AccWidth >= 54)
    else $fatal(1, "cmx_pe: accumulator narrower than 54 bits");

  assert property (@(posedge clk) disable iff (!rst_n) !(capture && shift))
  else $error("cmx_pe: capture and drain shift in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      mul_valid && !flush && mul_fp |=> align_term >= -TermMax && align_term <= TermMax)
  else $error("cmx_pe: E4M3 term out of range");

  assert property (@(posedge clk) disable iff (!rst_n) align_valid |-> !$isunknown(align_term))
  else $error("cmx_pe: unknown term accumulated");
`endif

endmodule
