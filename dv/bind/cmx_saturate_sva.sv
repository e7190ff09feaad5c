// ============================================================================
// cmx_saturate_sva.sv : saturating counter checker and its binds
// ============================================================================
`default_nettype none

module cmx_saturate_sva #(
    parameter int unsigned Width = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic [Width-1:0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count >= $past(count))
  else $error("cmx_saturate_sva: counter wrapped");

  assert property (@(posedge clk) disable iff (!rst_n) !clear && count == '1 |=> count == '1)
  else $error("cmx_saturate_sva: counter left its maximum without a clear");

endmodule

// ============================================================================
// Binds
// ============================================================================
bind cmx_screen_count cmx_saturate_sva #(
    .Width(32)
) u_nan_count_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(flush || cmd_start),
    .count(nan_count)
);

bind cmx_screen_count cmx_saturate_sva #(
    .Width(32)
) u_subnormal_count_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(flush || cmd_start),
    .count(subnormal_count)
);

bind cmx_post cmx_saturate_sva #(
    .Width(32)
) u_sat_count_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(flush || cmd_start),
    .count(sat_count)
);

bind cmx_writer cmx_saturate_sva #(
    .Width(16)
) u_suppressed_count_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(flush || cmd_start),
    .count(suppressed_count)
);

bind cmx_csr cmx_saturate_sva #(
    .Width(32)
) u_commands_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .count(counter_q[0])
);

bind cmx_csr cmx_saturate_sva #(
    .Width(32)
) u_errors_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .count(counter_q[1])
);

bind cmx_csr cmx_saturate_sva #(
    .Width(32)
) u_nans_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .count(counter_q[2])
);

bind cmx_csr cmx_saturate_sva #(
    .Width(32)
) u_subnormals_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .count(counter_q[3])
);

bind cmx_csr cmx_saturate_sva #(
    .Width(32)
) u_saturations_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .count(counter_q[4])
);

bind cmx_csr cmx_saturate_sva #(
    .Width(32)
) u_suppressed_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .count(counter_q[5])
);

bind cmx_csr cmx_saturate_sva #(
    .Width(32)
) u_busy_cycles_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .count(counter_q[6])
);

bind cmx_csr cmx_saturate_sva #(
    .Width(32)
) u_wavefronts_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .count(counter_q[7])
);

`default_nettype wire
