// ============================================================================
// cmx_vec_abort_sva.sv : vector abort completion bound binding
// ============================================================================
`default_nettype none

// The checker of the matrix engine is reused with the proved bound, so an
// abort whose ports met the stall limits must end within 110 cycles.
bind cmx_vec_top cmx_abort_sva #(
    .AcceptStall(8),
    .ReadLatency(32),
    .AbortBound (110)
) u_vec_abort_sva (
    .clk           (clk),
    .rst_n         (rst_n_sync),
    .abort         (abort),
    .seq_aborting  (seq_aborting),
    .abort_done    (abort_done),
    .rd_a_req_valid(rd_a_req_valid),
    .rd_a_req_ready(rd_a_req_ready),
    .rd_a_rsp_valid(rd_a_rsp_valid),
    .rd_b_req_valid(rd_b_req_valid),
    .rd_b_req_ready(rd_b_req_ready),
    .rd_b_rsp_valid(rd_b_rsp_valid),
    .wr_req_valid  (wr_req_valid),
    .wr_req_ready  (wr_req_ready)
);

`default_nettype wire
