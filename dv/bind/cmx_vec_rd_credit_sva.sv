// ============================================================================
// cmx_vec_rd_credit_sva.sv : vector read credit checker
// ============================================================================
`default_nettype none

module cmx_vec_rd_credit_sva #(
    parameter int unsigned Credits     = 32,
    parameter int unsigned CreditWidth = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   read_taken,
    input logic                   rsp_push,
    input logic                   rsp_push_ready,
    input logic                   beat_valid,
    input logic                   beat_taken,
    input logic [CreditWidth-1:0] credits_held
);

  localparam int unsigned CountWidth = CreditWidth + 2;

  typedef logic [CountWidth-1:0] count_t;

  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------
  // Reads of the generator taken by the mux and not yet answered, and
  // answers in the response FIFO
  count_t reads_open;
  count_t beats_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open   <= '0;
      beats_queued <= '0;
    end else if (flush) begin
      reads_open   <= '0;
      beats_queued <= '0;
    end else begin
      reads_open   <= reads_open + count_t'(read_taken) - count_t'(rsp_push);
      beats_queued <= beats_queued + count_t'(rsp_push) - count_t'(beat_taken);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_open + beats_queued <= count_t'(Credits))
  else $error("cmx_vec_rd_credit_sva: reads open and beats queued pass the credits");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> rsp_push_ready)
  else $error("cmx_vec_rd_credit_sva: response lost at a full response FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      count_t'(credits_held) == reads_open + beats_queued)
  else $error("cmx_vec_rd_credit_sva: credit count differs from the reads out");

  assert property (@(posedge clk) disable iff (!rst_n) flush |-> reads_open == '0)
  else $error("cmx_vec_rd_credit_sva: flush with a read still open");

  assert property (@(posedge clk) disable iff (!rst_n) flush |=> credits_held == '0 && !beat_valid)
  else $error("cmx_vec_rd_credit_sva: credits not returned by the flush");

endmodule

bind cmx_vec_top cmx_vec_rd_credit_sva #(
    .Credits    (Cfg.rd_outstanding),
    .CreditWidth($clog2(Cfg.rd_outstanding + 1))
) u_rd_credit_a_sva (
    .clk           (clk),
    .rst_n         (rst_n_sync),
    .flush         (flush),
    .read_taken    (agen_a_req_valid && agen_a_req_ready),
    .rsp_push      (a_rsp_valid),
    .rsp_push_ready(rsp_a_push_ready),
    .beat_valid    (beat_a_valid),
    .beat_taken    (beat_a_valid && beat_a_ready),
    .credits_held  (u_agen_a.open_q)
);

bind cmx_vec_top cmx_vec_rd_credit_sva #(
    .Credits    (Cfg.rd_outstanding),
    .CreditWidth($clog2(Cfg.rd_outstanding + 1))
) u_rd_credit_b_sva (
    .clk           (clk),
    .rst_n         (rst_n_sync),
    .flush         (flush),
    .read_taken    (agen_b_req_valid && agen_b_req_ready),
    .rsp_push      (b_rsp_valid),
    .rsp_push_ready(rsp_b_push_ready),
    .beat_valid    (beat_b_valid),
    .beat_taken    (beat_b_valid && beat_b_ready),
    .credits_held  (u_agen_b.open_q)
);

`default_nettype wire
