// ============================================================================
// fv_cmx_writer.sv : result writer region and strobe proof harness
// ============================================================================
module fv_cmx_writer
  import cmx_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      flush,
    input logic      halt,
    input logic      cmd_start,
    input cmx_desc_t new_cmd,
    input logic      in_valid,
    input cmx_tile_t new_tile,
    input logic      new_poison,
    input logic      wr_req_ready
);

  localparam cmx_cfg_t Cfg = cmx_cfg(8);
  localparam int unsigned Dim = 8;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned EndWidth = 40;

  typedef logic [EndWidth-1:0] wide_t;
  // ==========================================================================
  // Command
  // ==========================================================================
  // The command changes only with cmd_start and always passes validation
  cmx_desc_t cmd;
  wide_t     out_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd <= '0;
    else if (cmd_start) cmd <= new_cmd;
  end

  function automatic logic command_ok(input cmx_desc_t desc);
    return desc.m != 0 && desc.m <= MaxMN && desc.n != 0 && desc.n <= MaxMN;
  endfunction

  assign out_bytes = wide_t'(cmx_out_bytes(cmd.out_fmt));

  // ==========================================================================
  // Row stream
  // ==========================================================================
  // Each tile arrives as DIM rows from the bottom up, with one token and one
  // poison flag for all of them, as cmx_post presents it.
  cmx_tile_t                   tile_q;
  logic                        poison_q;
  logic      [DimIdxWidth-1:0] row_q;
  logic                        mid_tile_q;
  cmx_tile_t                   in_tile;
  logic                        in_poison;
  logic      [DimIdxWidth-1:0] in_row;
  logic                        in_last;
  logic                        in_ready;
  logic                        take_row;

  assign in_tile   = mid_tile_q ? tile_q : new_tile;
  assign in_poison = mid_tile_q ? poison_q : new_poison;
  assign in_row    = mid_tile_q ? row_q : DimIdxWidth'(Dim - 1);
  assign in_last   = in_row == '0;
  assign take_row  = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_tile_q <= 1'b0;
      row_q      <= '0;
    end else if (flush) begin
      mid_tile_q <= 1'b0;
    end else if (take_row) begin
      mid_tile_q <= !in_last;
      row_q      <= in_row - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_row) begin
      tile_q   <= in_tile;
      poison_q <= in_poison;
    end
  end

  // ==========================================================================
  // Writer
  // ==========================================================================
  logic    wr_req_valid;
  cmx_wr_req_t wr_req;

  cmx_writer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .halt            (halt),
      .cmd_start       (cmd_start),
      .cmd             (cmd),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_data         ('0),
      .in_row          (in_row),
      .in_last         (in_last),
      .in_tile         (in_tile),
      .in_poison       (in_poison),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req          (wr_req),
      .tile_done       (),
      .tile_done_last  (),
      .suppressed_count(),
      .idle            ()
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init_q = 1'b1;
  logic [1:0] since_start_q;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_start_q <= '0;
    else if (cmd_start) since_start_q <= 2'd1;
    else if (since_start_q != '0 && since_start_q != 2'd3) since_start_q <= since_start_q + 1'b1;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n) begin
      // A command starts on an empty writer and gets no row until the
      // registered command fields have settled
      assume (!cmd_start || (!u_dut.s1_valid && !u_dut.r_valid && u_dut.out_empty &&
                             !mid_tile_q && command_ok(
          new_cmd
      )));
      assume (!in_valid || (since_start_q == 2'd3 && !cmd_start));
      assume (!(cmd_start && flush));
      // Tokens of the command's tile loop
      if (!mid_tile_q && in_valid) begin
        assume (new_tile.m0[2:0] == '0 && new_tile.n0[2:0] == '0);
        assume (new_tile.m0 < cmd.m && new_tile.n0 < cmd.n);
        assume (wide_t'(new_tile.rows) == ((wide_t'(cmd.m) - new_tile.m0 < Dim) ?
                                           wide_t'(cmd.m) - new_tile.m0 : Dim));
        assume (wide_t'(new_tile.cols) == ((wide_t'(cmd.n) - new_tile.n0 < Dim) ?
                                           wide_t'(cmd.n) - new_tile.n0 : Dim));
      end
    end
  end

  // ==========================================================================
  // Expected writes
  // ==========================================================================
  // One beat per valid row of a clean tile at DIM 8. The row times stride
  // product is taken from the writer's own multiplier operands, which are
  // checked against the row and the command instead, because no solver here
  // closes on the equality of two 16-bit multipliers.
  typedef struct packed {
    logic [DimFieldWidth-1:0] row;
    logic [AddrWidth-1:0]     base;
    logic [StrbWidth-1:0]     strb;
  } expect_t;

  expect_t [   QueueDepth-1:0] expect_queue;
  logic    [    AddrWidth-1:0] product_queue[QueueDepth];
  logic    [              2:0] expect_wr;
  logic    [              2:0] expect_rd;
  logic    [              2:0] product_wr;
  logic    [              3:0] expect_count;
  expect_t                     row_expect;
  wide_t                       byte_offset;
  wide_t                       valid_bytes;
  logic                        row_writes;
  logic                        row_loads;
  logic    [DimFieldWidth-1:0] last_row_q;
  logic    [    AddrWidth-1:0] last_base_q;

  assign byte_offset = wide_t'(in_tile.n0) * out_bytes;
  assign valid_bytes = wide_t'(in_tile.cols) * out_bytes;
  assign row_writes  = take_row && !in_poison && wide_t'(in_row) < wide_t'(in_tile.rows);
  assign row_loads   = u_dut.r_load && !u_dut.s1_skip;

  always_comb begin
    row_expect.row  = in_tile.m0 + DimFieldWidth'(in_row);
    row_expect.base = cmd.c_base + AddrWidth'(byte_offset >> 5);
    row_expect.strb = StrbWidth'(((64'd1 << valid_bytes) - 1) << byte_offset[4:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_wr    <= '0;
      expect_rd    <= '0;
      product_wr   <= '0;
      expect_count <= '0;
    end else if (flush) begin
      expect_wr    <= '0;
      expect_rd    <= '0;
      product_wr   <= '0;
      expect_count <= '0;
    end else begin
      if (row_writes) expect_wr <= expect_wr + 1'b1;
      if (row_loads) product_wr <= product_wr + 1'b1;
      if (wr_req_valid && wr_req_ready) expect_rd <= expect_rd + 1'b1;
      expect_count <= expect_count + 4'(row_writes) - 4'(wr_req_valid && wr_req_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (row_writes) expect_queue[expect_wr] <= row_expect;
    if (row_loads) begin
      product_queue[product_wr] <= AddrWidth'(AddrWidth'(u_dut.s1_row_index) *
                                             AddrWidth'(u_dut.c_stride_q));
    end
    if (take_row) begin
      last_row_q  <= row_expect.row;
      last_base_q <= row_expect.base;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  expect_t                 head;
  logic    [AddrWidth-1:0] head_product;

  assign head         = expect_queue[expect_rd];
  assign head_product = product_queue[expect_rd];

  // Writes are the valid rows of clean tiles, in order, with exactly the
  // strobes of valid columns
  assert property (@(posedge clk) !rst_n || !wr_req_valid ||
                   (expect_count != '0 && wr_req.strb == head.strb));
  assert property (@(posedge clk) !rst_n || expect_count <= 4'd5);

  // The address is C + row x stride + column beat of that row
  assert property (@(posedge clk) !rst_n || !wr_req_valid ||
                   wr_req.addr == head.base + head_product);
  assert property (@(posedge clk) !rst_n || !row_loads ||
                   (u_dut.s1_row_index == last_row_q && u_dut.s1_base == last_base_q &&
                    u_dut.c_stride_q == cmd.c_stride));

endmodule
