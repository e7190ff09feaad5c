// ============================================================================
// cmx_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================
module cmx_ram_1r1w #(
    parameter type         data_t = logic,
    parameter int unsigned Words  = 64
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      wr_en,
    input  logic  [$clog2(Words)-1:0] wr_addr,
    input  data_t                     wr_data,
    input  logic                      rd_en,
    input  logic  [$clog2(Words)-1:0] rd_addr,
    output data_t                     rd_data
);

  localparam int unsigned Bits = $bits(data_t);
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = Words * Bits > FlopMaxBits;

  // Macro geometry
  localparam int unsigned MacroWords = (Words <= 32) ? 32 : (Words <= 64) ? 64 : 128;
  localparam int unsigned MacroBits = (MacroWords == 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam int unsigned Columns = (Bits + MacroBits - 1) / MacroBits;
  localparam int unsigned TiledBits = Columns * MacroBits;

  if (UseMacro) begin : g_macro
    logic [MacroAddrWidth-1:0] macro_wr_addr;
    logic [MacroAddrWidth-1:0] macro_rd_addr;
    logic [     TiledBits-1:0] tiled_wr_data;
    // Pad bits of the last column are written as zero and never read
    // verilator lint_off UNUSEDSIGNAL
    logic [     TiledBits-1:0] tiled_rd_data;
    // verilator lint_on UNUSEDSIGNAL

    assign macro_wr_addr = MacroAddrWidth'(wr_addr);
    assign macro_rd_addr = MacroAddrWidth'(rd_addr);

    always_comb begin
      tiled_wr_data           = '0;
      tiled_wr_data[Bits-1:0] = wr_data;
    end

    assign rd_data = data_t'(tiled_rd_data[Bits-1:0]);

    // ------------------------------------------------------------------------
    // Register-file columns
    // ------------------------------------------------------------------------
    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (MacroWords == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(tiled_rd_data[c*MacroBits+:MacroBits]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (tiled_wr_data[c*MacroBits+:MacroBits]),
            .wmask_in ({MacroBits{1'b1}})
        );
      end else if (MacroWords == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(tiled_rd_data[c*MacroBits+:MacroBits]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (tiled_wr_data[c*MacroBits+:MacroBits]),
            .wmask_in ({MacroBits{1'b1}})
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(tiled_rd_data[c*MacroBits+:MacroBits]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (tiled_wr_data[c*MacroBits+:MacroBits]),
            .wmask_in ({MacroBits{1'b1}})
        );
      end
    end
  end else begin : g_flops
    data_t mem[Words];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (Words >= 2 && (Words & (Words - 1)) == 0)
    else $fatal(1, "cmx_ram_1r1w: Words must be a power of two");

  initial
    assert (!UseMacro || Words <= 128)
    else $fatal(1, "cmx_ram_1r1w: no register file holds %0d words", Words);

  // The macros leave a read of the word written on the same edge undefined,
  // so every user keeps the two apart.
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en && wr_addr == rd_addr))
  else $error("cmx_ram_1r1w: read and write of one word in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}))
  else $error("cmx_ram_1r1w: unknown enable");
`endif

endmodule
