// ============================================================================
// cmx_fp_imul.sv : two-stage unsigned multiply with addend
// ============================================================================
module cmx_fp_imul #(
    parameter int unsigned AWidth   = 24,
    parameter int unsigned BWidth   = 24,
    parameter int unsigned Slices   = 2,
    parameter int unsigned OutWidth = AWidth + BWidth,
    parameter int unsigned Drop     = 0,
    parameter bit          Subtract = 1'b0
) (
    input  logic                     clk,
    input  logic [       AWidth-1:0] a,
    input  logic [       BWidth-1:0] b,
    input  logic [     OutWidth-1:0] addend,
    output logic [OutWidth-Drop-1:0] result
);

  localparam int unsigned SliceWidth = (BWidth + Slices - 1) / Slices;
  localparam int unsigned PadWidth = SliceWidth * Slices;
  localparam int unsigned PartWidth = AWidth + SliceWidth;

  // ==========================================================================
  // Stage 1: partial products
  // ==========================================================================
  logic [PadWidth-1:0] b_padded;

  assign b_padded = PadWidth'(b);

  logic [  PartWidth-1:0] s1_part  [Slices];
  logic [   OutWidth-1:0] s1_addend;

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < Slices; slice++) begin
      s1_part[slice] <= a * b_padded[slice*SliceWidth+:SliceWidth];
    end
    s1_addend <= addend;
  end

  // ==========================================================================
  // Stage 2: sum
  // ==========================================================================
  // The sum is taken modulo 2^OutWidth and its low Drop bits are discarded,
  // which gives the floor of the sum over 2^Drop.
  logic [OutWidth-1:0] product;
  logic [OutWidth-1:0] total;

  always_comb begin
    product = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      product = product + (OutWidth'(s1_part[slice]) << (slice * SliceWidth));
    end
  end

  assign total = Subtract ? s1_addend - product : s1_addend + product;

  always_ff @(posedge clk) begin
    result <= total[OutWidth-1:Drop];
  end

endmodule
