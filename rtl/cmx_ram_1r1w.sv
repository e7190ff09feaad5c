// ============================================================================
// cmx_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================
module cmx_ram_1r1w #(
    parameter type         data_t = logic,
    parameter int unsigned Words  = 64
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(Words)-1:0] wr_addr,
    input  data_t                    wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(Words)-1:0] rd_addr,
    output data_t                    rd_data
);

  // Behavioural model. A read of the address being written returns the old
  // word, which matches the register-file macros this maps to.
  data_t mem[Words];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial assert (Words >= 2 && (Words & (Words - 1)) == 0)
  else $fatal(1, "cmx_ram_1r1w: Words must be a power of two");
`endif

endmodule
