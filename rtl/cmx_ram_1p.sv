// ============================================================================
// cmx_ram_1p.sv : one-port RAM wrapper
// ============================================================================
module cmx_ram_1p #(
    parameter type         data_t = logic,
    parameter int unsigned Words  = 256
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      en,
    input  logic                      we,
    input  logic  [$clog2(Words)-1:0] addr,
    input  data_t                     wr_data,
    output data_t                     rd_data
);

  localparam int unsigned Bits = $bits(data_t);
  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = Words * Bits > FlopMaxBits;

  // Macro geometry
  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroBits = 256;
  localparam int unsigned MacroAddrWidth = 8;
  localparam int unsigned Banks = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned Columns = (Bits + MacroBits - 1) / MacroBits;
  localparam int unsigned TiledBits = Columns * MacroBits;

  if (UseMacro) begin : g_macro
    logic [MacroAddrWidth-1:0]                cell_addr;
    logic [     BankWidth-1:0]                bank;
    logic [     BankWidth-1:0]                bank_q;
    logic [     TiledBits-1:0]                tiled_wr_data;
    // Pad bits of the last column are written as zero and never read
    // verilator lint_off UNUSEDSIGNAL
    logic [         Banks-1:0][TiledBits-1:0] tiled_rd_data;
    // verilator lint_on UNUSEDSIGNAL

    if (Banks > 1) begin : g_banked
      assign cell_addr = addr[MacroAddrWidth-1:0];
      assign bank      = addr[AddrWidth-1:MacroAddrWidth];
    end else begin : g_single
      assign cell_addr = MacroAddrWidth'(addr);
      assign bank      = '0;
    end

    always_comb begin
      tiled_wr_data           = '0;
      tiled_wr_data[Bits-1:0] = wr_data;
    end

    // The bank of the last read picks the output, since the macros drive
    // their outputs in the cycle after the read.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q <= '0;
      end else if (en && !we) begin
        bank_q <= bank;
      end
    end

    assign rd_data = data_t'(tiled_rd_data[bank_q][Bits-1:0]);

    // ------------------------------------------------------------------------
    // RAM macros
    // ------------------------------------------------------------------------
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic select;

      assign select = en && (bank == BankWidth'(b));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(cell_addr),
            .wd_in  (tiled_wr_data[c*MacroBits+:MacroBits]),
            .rd_out (tiled_rd_data[b][c*MacroBits+:MacroBits])
        );
      end
    end
  end else begin : g_flops
    data_t mem[Words];

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (en && !we) rd_data <= mem[addr];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (Words >= 2 && (Words & (Words - 1)) == 0)
    else $fatal(1, "cmx_ram_1p: Words must be a power of two");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en))
  else $error("cmx_ram_1p: unknown enable");

  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}))
  else $error("cmx_ram_1p: unknown write enable or address");
`endif

endmodule
