// ============================================================================
// cmx_screen_count.sv : per-command saturating screen counts
// ============================================================================
module cmx_screen_count #(
    parameter int unsigned Lanes = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       cmd_start,
    input  logic                       beat_valid,
    input  logic [$clog2(Lanes+1)-1:0] beat_nans,
    input  logic [$clog2(Lanes+1)-1:0] beat_subnormals,
    input  logic                       beat_zeroed,
    output logic [               31:0] nan_count,
    output logic [               31:0] subnormal_count,
    output logic                       nan_zeroed,
    output logic                       pending
);

  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);

  // --------------------------------------------------------------------------
  // Beat tallies
  // --------------------------------------------------------------------------
  logic                      tally_valid;
  logic [LaneCountWidth-1:0] tally_nans;
  logic [LaneCountWidth-1:0] tally_subnormals;
  logic                      tally_zeroed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tally_valid <= 1'b0;
    else if (flush) tally_valid <= 1'b0;
    else tally_valid <= beat_valid;
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      tally_nans       <= beat_nans;
      tally_subnormals <= beat_subnormals;
      tally_zeroed     <= beat_zeroed;
    end
  end

  assign pending = tally_valid;

  // --------------------------------------------------------------------------
  // Command counts
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nan_count       <= '0;
      subnormal_count <= '0;
      nan_zeroed      <= 1'b0;
    end else if (flush || cmd_start) begin
      nan_count       <= '0;
      subnormal_count <= '0;
      nan_zeroed      <= 1'b0;
    end else if (tally_valid) begin
      nan_count       <= cmx_pkg::cmx_add_saturate(nan_count, 32'(tally_nans));
      subnormal_count <= cmx_pkg::cmx_add_saturate(subnormal_count, 32'(tally_subnormals));
      nan_zeroed      <= nan_zeroed || tally_zeroed;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !flush && !cmd_start && !$past(
      flush
  ) && !$past(
      cmd_start
  ) |-> nan_count >= $past(
      nan_count
  ) && subnormal_count >= $past(
      subnormal_count
  ))
  else $error("cmx_screen_count: a screen count wrapped");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_nans <= LaneCountWidth'(Lanes) && beat_subnormals <= LaneCountWidth'(Lanes))
  else $error("cmx_screen_count: beat count above the lane count");
`endif

endmodule
