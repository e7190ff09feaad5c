// ============================================================================
// fv_abort_env.svh : port stall and drain limits of the abort bound proofs
// ============================================================================
  localparam int unsigned AcceptStall = 8;
  localparam int unsigned ReadLatency = 32;
  localparam int unsigned QuietMargin = 2;
  localparam int unsigned PortQuiet = 2 * ReadLatency + 3 * AcceptStall + QuietMargin;

  logic [7:0] halt_age_q;
  logic [7:0] abort_age_q;
  logic [5:0] desc_wait_q;
  logic [5:0] desc_age_q;
  logic       abort_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_age_q   <= '0;
      abort_age_q  <= '0;
      abort_open_q <= 1'b0;
      desc_wait_q  <= '0;
      desc_age_q   <= '0;
    end else begin
      if (!halt || flush) halt_age_q <= '0;
      else if (halt_age_q != '1) halt_age_q <= halt_age_q + 1'b1;

      if (abort_done) begin
        abort_open_q <= 1'b0;
        abort_age_q  <= '0;
      end else if (u_dut.u_ring.abort_now) begin
        abort_open_q <= 1'b1;
        abort_age_q  <= 8'd1;
      end else if (abort_open_q && abort_age_q != '1) begin
        abort_age_q <= abort_age_q + 1'b1;
      end

      if (desc_req_valid && !desc_req_ready) desc_wait_q <= desc_wait_q + 1'b1;
      else desc_wait_q <= '0;

      if (desc_rsp_valid || desc_open == '0) desc_age_q <= '0;
      else desc_age_q <= desc_age_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(halt && 32'(halt_age_q) >= PortQuiet) || (rd_a_idle && rd_b_idle && wr_idle));
      assume (32'(desc_wait_q) < AcceptStall - 1 || !desc_req_valid || desc_req_ready);
      assume (32'(desc_age_q) < ReadLatency - 1 || desc_open == '0 || desc_rsp_valid);
    end
  end

  assert property (@(posedge clk) !rst_n || desc_open <= 2'd1);
  assert property (@(posedge clk) !rst_n || 32'(abort_age_q) <= AbortBound);
