// ============================================================================
// cmx_vec_writer_sva.sv : vector writer Y region and strobe checker
// ============================================================================
`default_nettype none

module cmx_vec_writer_sva (
    input logic                                                clk,
    input logic                                                rst_n,
    input cmx_vec_pkg::cmx_vec_desc_t                          cmd,
    input logic                                                wr_req_valid,
    input logic                       [cmx_pkg::AddrWidth-1:0] wr_addr,
    input logic                       [cmx_pkg::StrbWidth-1:0] wr_strb
);

  import cmx_pkg::*;
  import cmx_vec_pkg::*;

  // --------------------------------------------------------------------------
  // Row and beat of the write
  // --------------------------------------------------------------------------
  // A write must fall in beat b of a row r of the command, below the row's
  // beat count, with strobes on exactly the row's bytes of that beat.
  longint unsigned                 row_bytes;
  longint unsigned                 out_beats;
  longint unsigned                 offset;
  longint unsigned                 row;
  longint unsigned                 beat;
  longint unsigned                 bytes_left;
  logic                            in_y;
  logic            [StrbWidth-1:0] expect_strb;

  always_comb begin
    row_bytes   = longint'(cmd.len) * longint'(vec_fmt_bytes(cmd.out_fmt));
    out_beats   = (row_bytes + 31) / 32;
    in_y        = longint'(wr_addr) >= longint'(cmd.y_base);
    offset      = longint'(wr_addr) - longint'(cmd.y_base);
    row         = (cmd.rows > 1 && cmd.y_stride != 0) ? offset / longint'(cmd.y_stride) : 0;
    beat        = offset - row * longint'(cmd.y_stride);
    bytes_left  = (beat * 32 < row_bytes) ? row_bytes - beat * 32 : 0;
    expect_strb = (bytes_left >= 32) ? '1 : StrbWidth'((33'd1 << bytes_left) - 1);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> in_y && row < longint'(cmd.rows) && beat < out_beats)
  else $error("cmx_vec_writer_sva: write at %h outside the Y rows", wr_addr);

  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> wr_strb == expect_strb)
  else $error("cmx_vec_writer_sva: strobes %h off the row's bytes", wr_strb);

endmodule

bind cmx_vec_writer cmx_vec_writer_sva u_writer_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd         (cmd),
    .wr_req_valid(wr_req_valid),
    .wr_addr     (wr_req.addr),
    .wr_strb     (wr_req.strb)
);

`default_nettype wire
