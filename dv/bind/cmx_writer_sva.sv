// ============================================================================
// cmx_writer_sva.sv : result writer region and strobe checker
// ============================================================================
`default_nettype none

module cmx_writer_sva #(
    parameter int unsigned Dim = 32
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          flush,
    input cmx_pkg::cmx_desc_t                            cmd,
    input logic                                          in_valid,
    input logic                                          in_ready,
    input logic               [cmx_pkg::DimIdxWidth-1:0] in_row,
    input logic                                          in_last,
    input cmx_pkg::cmx_tile_t                            in_tile,
    input logic                                          in_poison,
    input logic                                          wr_req_valid,
    input logic                                          wr_req_ready,
    input logic               [  cmx_pkg::AddrWidth-1:0] wr_addr,
    input logic               [  cmx_pkg::StrbWidth-1:0] wr_strb
);

  import cmx_pkg::*;

  localparam int unsigned QueueDepth = 64;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [StrbWidth-1:0] strb;
  } beat_t;

  // --------------------------------------------------------------------------
  // Expected beats
  // --------------------------------------------------------------------------
  // Each valid row of a clean tile writes the beats that hold its valid
  // bytes, with strobes on exactly those bytes, in row order.
  beat_t           expect_queue  [QueueDepth];
  int unsigned     expect_wr;
  int unsigned     expect_rd;
  int unsigned     expect_count;
  logic            tile_poison_q;
  longint unsigned region_end;

  always_comb begin
    region_end = longint'(cmd.c_base) + (longint'(cmd.m) - 1) * longint'(cmd.c_stride) +
        (longint'(cmd.n) * longint'(cmx_out_bytes(cmd.out_fmt)) + 31) / 32;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_wr     <= 0;
      expect_rd     <= 0;
      expect_count  <= 0;
      tile_poison_q <= 1'b0;
    end else if (flush) begin
      expect_wr     <= 0;
      expect_rd     <= 0;
      expect_count  <= 0;
      tile_poison_q <= 1'b0;
    end else begin
      automatic int unsigned pushed = 0;
      automatic int unsigned popped = 0;

      if (in_valid && in_ready) begin
        automatic logic writes = !in_poison && !tile_poison_q && in_row < in_tile.rows;
        automatic longint unsigned out_bytes = longint'(cmx_out_bytes(cmd.out_fmt));
        automatic longint unsigned first_byte = longint'(in_tile.n0) * out_bytes;
        automatic longint unsigned end_byte = first_byte + longint'(in_tile.cols) * out_bytes;
        automatic
        longint unsigned
        row_base = longint'(cmd.c_base) +
            (longint'(in_tile.m0) + longint'(in_row)) * longint'(cmd.c_stride);

        tile_poison_q <= !in_last && (tile_poison_q || in_poison);
        if (writes) begin
          for (longint unsigned beat = first_byte / 32; beat * 32 < end_byte; beat++) begin
            automatic beat_t expected;
            expected.addr = AddrWidth'(row_base + beat);
            for (int y = 0; y < StrbWidth; y++) begin
              expected.strb[y] = (beat * 32 + y >= first_byte) && (beat * 32 + y < end_byte);
            end
            expect_queue[(expect_wr+pushed)%QueueDepth] = expected;
            pushed++;
          end
        end
      end

      if (wr_req_valid && wr_req_ready) popped = 1;
      expect_wr    <= (expect_wr + pushed) % QueueDepth;
      expect_rd    <= (expect_rd + popped) % QueueDepth;
      expect_count <= expect_count + pushed - popped;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> longint'(wr_addr) >= longint'(cmd.c_base) && longint'(wr_addr) < region_end)
  else $error("cmx_writer_sva: write outside the C region");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> expect_count != 0 && wr_addr == expect_queue[expect_rd].addr &&
      wr_strb == expect_queue[expect_rd].strb)
  else $error("cmx_writer_sva: write is not the next valid beat of a clean tile");

endmodule

bind cmx_writer cmx_writer_sva #(
    .Dim(Cfg.dim)
) u_writer_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .cmd         (cmd),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_row      (in_row),
    .in_last     (in_last),
    .in_tile     (in_tile),
    .in_poison   (in_poison),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_addr     (wr_req.addr),
    .wr_strb     (wr_req.strb)
);

`default_nettype wire
