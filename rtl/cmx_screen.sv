// ============================================================================
// cmx_screen.sv : E4M3 NaN and subnormal input screen
// ============================================================================
module cmx_screen #(
    parameter int unsigned Lanes = 32
) (
    input  logic                            enable,
    input  logic                            zero_nan,
    input  logic [          Lanes-1:0][7:0] in_data,
    output logic [          Lanes-1:0][7:0] out_data,
    output logic [$clog2(Lanes+1)-1:0]      nan_count,
    output logic [$clog2(Lanes+1)-1:0]      subnormal_count,
    output logic                            nan_zeroed
);

  localparam int unsigned CountWidth = $clog2(Lanes + 1);

  logic [Lanes-1:0] is_nan;
  logic [Lanes-1:0] is_subnormal;

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      is_nan[i]       = enable && (in_data[i][6:0] == 7'h7F);
      is_subnormal[i] = enable && (in_data[i][6:3] == 4'h0) && (in_data[i][2:0] != 3'h0);
      out_data[i]     = (is_nan[i] && zero_nan) ? 8'h00 : in_data[i];
    end
  end

  // --------------------------------------------------------------------------
  // Lane counts
  // --------------------------------------------------------------------------
  always_comb begin
    nan_count       = '0;
    subnormal_count = '0;
    for (int i = 0; i < Lanes; i++) begin
      nan_count       = nan_count + CountWidth'(is_nan[i]);
      subnormal_count = subnormal_count + CountWidth'(is_subnormal[i]);
    end
  end

  assign nan_zeroed = zero_nan && (|is_nan);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (Lanes >= 1)
    else $fatal(1, "cmx_screen: Lanes must be at least 1");

  always_comb begin
    if (!enable) assert (out_data == in_data && nan_count == '0 && subnormal_count == '0);
    assert ((is_nan & is_subnormal) == '0);
  end
`endif

endmodule
