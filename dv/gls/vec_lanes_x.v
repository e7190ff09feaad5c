// ============================================================================
// vec_lanes_x.v : vector lanes with unknown outputs for make xcheck
// ============================================================================
`timescale 1ns / 1ps

module cmx_vec_stats_lane (
    input          clk,
    input          rst_n,
    input          flush,
    input          softmax,
    input          layernorm,
    input  [ 33:0] scale,
    input          in_valid,
    input          in_first,
    input          in_last,
    input  [  1:0] in_cls,
    input  [ 33:0] in_value,
    input  [ 33:0] in_x0,
    output         kfin_valid,
    output [  1:0] kfin_took,
    output [ 67:0] kfin_key,
    output [ 63:0] kfin_int,
    output [  1:0] kfin_exact,
    output         afin_valid,
    output [111:0] afin_sum
);

  assign kfin_valid = 1'bx;
  assign kfin_took  = 2'bx;
  assign kfin_key   = 68'bx;
  assign kfin_int   = 64'bx;
  assign kfin_exact = 2'bx;
  assign afin_valid = 1'bx;
  assign afin_sum   = 112'bx;

endmodule

module cmx_vec_out_lane (
    input         clk,
    input  [33:0] offset,
    input         rst_n,
    input  [ 3:0] opcode,
    input  [33:0] x,
    input         force_zero,
    input         force_nan,
    input  [33:0] scale,
    input  [33:0] factor,
    input  [15:0] gamma,
    input  [15:0] beta,
    output [33:0] result
);

  assign result = 34'bx;

endmodule
