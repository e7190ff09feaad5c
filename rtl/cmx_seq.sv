// ============================================================================
// cmx_seq.sv : matrix engine tile loop and token FIFOs
// ============================================================================
module cmx_seq
  import cmx_pkg::*;
#(
    parameter cmx_cfg_t Cfg      = CmxCfgDefault,
    parameter type      rd_req_t = cmx_rd_req_t,
    parameter type      rd_rsp_t = cmx_rd_rsp_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // registers
    input  logic                                             enable,
    // abort is the name the top level uses for this signal
    // verilator lint_off SYMRSVDWORD
    input  logic                                             abort,
    // verilator lint_on SYMRSVDWORD
    input  logic              [                        15:0] ring_base,
    input  logic              [            RingIdxWidth-1:0] ring_tail,
    input  logic                                             head_wr,
    input  logic              [            RingIdxWidth-1:0] head_wr_value,
    output logic              [            RingIdxWidth-1:0] ring_head,
    output logic                                             seq_idle,
    output logic                                             seq_busy,
    output logic                                             seq_aborting,
    output logic                                             status_wr,
    output logic              [$clog2(Cfg.ring_entries)-1:0] status_wr_slot,
    output cmx_status_entry_t                                status_wr_entry,
    output logic                                             retire,
    output logic                                             retire_irq,
    output logic                                             retire_error,
    output logic                                             abort_done,
    // descriptor read and validation
    output logic                                             desc_req_valid,
    input  logic                                             desc_req_ready,
    output rd_req_t                                          desc_req,
    input  logic                                             desc_rsp_valid,
    input  rd_rsp_t                                          desc_rsp,
    output logic                                             chk_in_valid,
    output cmx_desc_t                                        chk_in_desc,
    input  logic                                             chk_out_valid,
    input  logic              [                         7:0] chk_out_code,
    input  logic                                             chk_busy,
    // command broadcast
    output cmx_desc_t                                        cmd,
    output logic                                             cmd_start,
    output logic                                             flush,
    output logic                                             halt,
    // tile tokens
    output logic                                             tok_a_valid,
    input  logic                                             tok_a_ready,
    output cmx_tile_t                                        tok_a,
    output logic                                             tok_b_valid,
    input  logic                                             tok_b_ready,
    output cmx_tile_t                                        tok_b,
    output logic                                             tok_o_valid,
    input  logic                                             tok_o_ready,
    output cmx_tile_t                                        tok_o,
    // completion and per-command counts
    input  logic                                             tile_done,
    input  logic                                             tile_done_last,
    input  logic              [                        15:0] suppressed_count,
    input  logic              [                        31:0] sat_count,
    input  logic                                             nan_out,
    input  logic              [                        31:0] a_nan_count,
    input  logic              [                        31:0] a_subnormal_count,
    input  logic                                             a_nan_zeroed,
    input  logic              [                        31:0] b_nan_count,
    input  logic              [                        31:0] b_subnormal_count,
    input  logic                                             b_nan_zeroed,
    // port idle reports
    input  logic                                             rd_a_idle,
    input  logic                                             rd_b_idle,
    input  logic                                             wr_idle
);

  localparam logic [DimFieldWidth-1:0] DimSize = DimFieldWidth'(Cfg.dim);
  localparam int unsigned NumTokenFifos = 3;

  // ==========================================================================
  // Counts of the running command
  // ==========================================================================
  cmx_status_entry_t run_entry;

  always_comb begin
    run_entry                       = '0;
    run_entry.flags[FlagNanZeroed]  = a_nan_zeroed || b_nan_zeroed;
    run_entry.flags[FlagNanOut]     = nan_out;
    run_entry.flags[FlagSaturated]  = sat_count != '0;
    run_entry.flags[FlagSuppressed] = suppressed_count != '0;
    run_entry.suppressed            = suppressed_count;
    run_entry.nan_count             = cmx_add_saturate(a_nan_count, b_nan_count);
    run_entry.subnormal_count       = cmx_add_saturate(a_subnormal_count, b_subnormal_count);
    run_entry.sat_count             = sat_count;
  end

  // ==========================================================================
  // Command ring
  // ==========================================================================
  logic accept;
  logic running;

  cmx_cmd_ring #(
      .RingEntries(Cfg.ring_entries),
      .desc_t     (cmx_desc_t),
      .rd_req_t   (rd_req_t),
      .rd_rsp_t   (rd_rsp_t)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .abort          (abort),
      .ring_base      (ring_base),
      .ring_tail      (ring_tail),
      .head_wr        (head_wr),
      .head_wr_value  (head_wr_value),
      .ring_head      (ring_head),
      .seq_idle       (seq_idle),
      .seq_busy       (seq_busy),
      .seq_aborting   (seq_aborting),
      .status_wr      (status_wr),
      .status_wr_slot (status_wr_slot),
      .status_wr_entry(status_wr_entry),
      .retire         (retire),
      .retire_irq     (retire_irq),
      .retire_error   (retire_error),
      .abort_done     (abort_done),
      .desc_req_valid (desc_req_valid),
      .desc_req_ready (desc_req_ready),
      .desc_req       (desc_req),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp       (desc_rsp),
      .chk_in_valid   (chk_in_valid),
      .chk_in_desc    (chk_in_desc),
      .chk_out_valid  (chk_out_valid),
      .chk_out_code   (chk_out_code),
      .chk_busy       (chk_busy),
      .accept         (accept),
      .cmd            (cmd),
      .cmd_start      (cmd_start),
      .running        (running),
      .flush          (flush),
      .halt           (halt),
      .loop_done      (tile_done && tile_done_last),
      .run_entry      (run_entry),
      .loop_idle      (rd_a_idle && rd_b_idle && wr_idle)
  );

  // ==========================================================================
  // Tile loop
  // ==========================================================================
  logic                          tile_valid_q;
  logic      [DimFieldWidth-1:0] m0_q;
  logic      [DimFieldWidth-1:0] n0_q;
  logic      [DimFieldWidth-1:0] m_left_q;
  logic      [DimFieldWidth-1:0] n_left_q;
  logic                          pset_q;
  logic                          first_col_q;
  logic                          last_col;
  logic                          last_cmd;
  logic                          tile_push;
  cmx_tile_t                     tile;
  logic      [NumTokenFifos-1:0] fifo_ready;
  logic      [NumTokenFifos-1:0] fifo_empty;

  assign last_col  = m_left_q <= DimSize;
  assign last_cmd  = last_col && n_left_q <= DimSize;
  assign tile_push = tile_valid_q && &fifo_ready && !halt;

  always_comb begin
    tile           = '0;
    tile.m0        = m0_q;
    tile.n0        = n0_q;
    tile.rows      = last_col ? DimCntWidth'(m_left_q) : DimCntWidth'(Cfg.dim);
    tile.cols      = (n_left_q <= DimSize) ? DimCntWidth'(n_left_q) : DimCntWidth'(Cfg.dim);
    tile.pset      = pset_q;
    tile.first_col = first_col_q;
    tile.last_col  = last_col;
    tile.last_cmd  = last_cmd;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_valid_q <= 1'b0;
      m0_q         <= '0;
      n0_q         <= '0;
      m_left_q     <= '0;
      n_left_q     <= '0;
      pset_q       <= 1'b0;
      first_col_q  <= 1'b0;
    end else if (flush) begin
      tile_valid_q <= 1'b0;
    end else if (cmd_start) begin
      tile_valid_q <= 1'b1;
      m0_q         <= '0;
      n0_q         <= '0;
      m_left_q     <= cmd.m;
      n_left_q     <= cmd.n;
      pset_q       <= 1'b0;
      first_col_q  <= 1'b1;
    end else if (tile_push) begin
      if (last_cmd) begin
        tile_valid_q <= 1'b0;
      end else if (last_col) begin
        m0_q        <= '0;
        m_left_q    <= cmd.m;
        n0_q        <= n0_q + DimSize;
        n_left_q    <= n_left_q - DimSize;
        pset_q      <= !pset_q;
        first_col_q <= 1'b1;
      end else begin
        m0_q        <= m0_q + DimSize;
        m_left_q    <= m_left_q - DimSize;
        first_col_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Token FIFOs
  // --------------------------------------------------------------------------
  logic      [NumTokenFifos-1:0] pop_valid;
  logic      [NumTokenFifos-1:0] pop_ready;
  cmx_tile_t [NumTokenFifos-1:0] pop_data;

  assign pop_ready = {tok_o_ready, tok_b_ready, tok_a_ready};

  for (genvar i = 0; i < NumTokenFifos; i++) begin : g_token_fifo
    // full and count repeat push_ready and empty
    // verilator lint_off PINCONNECTEMPTY
    cmx_fifo #(
        .data_t(cmx_tile_t),
        .Depth (Cfg.token_depth)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .push_valid(tile_push),
        .push_ready(fifo_ready[i]),
        .push_data (tile),
        .pop_valid (pop_valid[i]),
        .pop_ready (pop_ready[i]),
        .pop_data  (pop_data[i]),
        .empty     (fifo_empty[i]),
        .full      (),
        .count     ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  assign tok_a_valid = pop_valid[0];
  assign tok_a       = pop_data[0];
  assign tok_b_valid = pop_valid[1];
  assign tok_b       = pop_data[1];
  assign tok_o_valid = pop_valid[2];
  assign tok_o       = pop_data[2];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  initial
    assert (Cfg.dim == 8 || Cfg.dim == 16 || Cfg.dim == 32)
    else $fatal(1, "cmx_seq: dim must be 8, 16 or 32");

  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> &fifo_empty && !tile_valid_q)
  else $error("cmx_seq: token FIFO not empty at command start");

  for (genvar i = 0; i < NumTokenFifos; i++) begin : g_token_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_valid[i] && !pop_ready[i] && !flush |=> pop_valid[i] && $stable(
        pop_data[i]
    ))
    else $error("cmx_seq: tile token %0d withdrawn or changed", i);
  end

  assert property (@(posedge clk) clocked_q && !rst_n |-> pop_valid == '0)
  else $error("cmx_seq: tile token during reset");

  assert property (@(posedge clk) disable iff (!rst_n) tile_push |-> running)
  else $error("cmx_seq: tile token outside a running command");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !tile_valid_q)
  else $error("cmx_seq: command accepted with tiles of another still to issue");
`endif

endmodule
