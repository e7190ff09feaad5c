// ============================================================================
// fv_counters.sv : saturating counter proof harness
// ============================================================================
module fv_counters
  import cmx_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                cmd_start,
    input cmx_desc_t                           cmd,
    // cmx_csr
    input cmx_axil_req_t                       axil_req,
    input logic                                status_wr,
    input logic              [            2:0] status_wr_slot,
    input cmx_status_entry_t                   status_wr_entry,
    input logic                                retire,
    input logic                                retire_irq,
    input logic                                retire_error,
    input logic                                abort_done,
    input logic                                seq_busy,
    input logic                                wf_launch,
    // cmx_screen_count
    input logic                                beat_valid,
    input logic              [            3:0] beat_nans,
    input logic              [            3:0] beat_subnormals,
    input logic                                beat_zeroed,
    // cmx_writer
    input logic                                halt,
    input logic                                in_valid,
    input logic              [DimIdxWidth-1:0] in_row,
    input logic                                in_last,
    input cmx_tile_t                           in_tile,
    input logic                                in_poison,
    input logic                                wr_req_ready,
    // cmx_post
    input logic                                tok_valid,
    input cmx_tile_t                           tok,
    input logic                                dr_valid,
    input logic                                dr_last,
    input logic                                out_ready
);

  localparam cmx_cfg_t Cfg = '{
      dim: 8,
      spad_beats: 65536,
      ring_entries: 8,
      acc_width: 54,
      rd_outstanding: 4,
      token_depth: 4,
      b_fifo_depth: 8,
      a_slots: 3
  };
  localparam int unsigned NumCounters = 8;

  // ==========================================================================
  // Units
  // ==========================================================================
  // Only the counters are observed, so every other output is left open and
  // its logic drops out of the model.
  cmx_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .axil_req       (axil_req),
      .axil_rsp       (),
      .irq            (),
      .enable         (),
      .abort          (),
      .ring_base      (),
      .ring_tail      (),
      .head_wr        (),
      .head_wr_value  (),
      .ring_head      ('0),
      .seq_idle       (1'b1),
      .seq_busy       (seq_busy),
      .seq_aborting   (1'b0),
      .status_wr      (status_wr),
      .status_wr_slot (status_wr_slot),
      .status_wr_entry(status_wr_entry),
      .retire         (retire),
      .retire_irq     (retire_irq),
      .retire_error   (retire_error),
      .abort_done     (abort_done),
      .count_event    (wf_launch)
  );

  logic [31:0] nan_count;
  logic [31:0] subnormal_count;

  cmx_screen_count #(
      .Lanes(8)
  ) u_screen_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cmd_start      (cmd_start),
      .beat_valid     (beat_valid),
      .beat_nans      (beat_nans),
      .beat_subnormals(beat_subnormals),
      .beat_zeroed    (beat_zeroed),
      .nan_count      (nan_count),
      .subnormal_count(subnormal_count),
      .nan_zeroed     (),
      .pending        ()
  );

  logic [15:0] suppressed_count;

  cmx_writer #(
      .Cfg(Cfg)
  ) u_writer (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .halt            (halt),
      .cmd_start       (cmd_start),
      .cmd             (cmd),
      .in_valid        (in_valid),
      .in_ready        (),
      .in_data         ('0),
      .in_row          (in_row),
      .in_last         (in_last),
      .in_tile         (in_tile),
      .in_poison       (in_poison),
      .wr_req_valid    (),
      .wr_req_ready    (wr_req_ready),
      .wr_req          (),
      .tile_done       (),
      .tile_done_last  (),
      .suppressed_count(suppressed_count),
      .idle            ()
  );

  logic [31:0] sat_count;

  // The per-row saturation tally is cut to a free value in the script
  cmx_post #(
      .Cfg(Cfg)
  ) u_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .cmd_start (cmd_start),
      .cmd       (cmd),
      .tok_valid (tok_valid),
      .tok_ready (),
      .tok       (tok),
      .pw_valid  (1'b0),
      .pw        ('0),
      .pset_free (),
      .dr_valid  (dr_valid),
      .dr_ready  (),
      .dr_acc    ('0),
      .dr_nan    ('0),
      .dr_row    ('0),
      .dr_last   (dr_last),
      .dr_poison (1'b0),
      .out_valid (),
      .out_ready (out_ready),
      .out_data  (),
      .out_row   (),
      .out_last  (),
      .out_tile  (),
      .out_poison(),
      .sat_count (sat_count),
      .nan_out   ()
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // ==========================================================================
  // Previous values
  // ==========================================================================
  typedef logic [NumCounters-1:0][31:0] csr_words_t;

  csr_words_t        csr_words;
  csr_words_t        csr_words_q;
  logic              checked_q;
  logic              clear_q;
  logic       [31:0] nan_count_q;
  logic       [31:0] subnormal_count_q;
  logic       [15:0] suppressed_count_q;
  logic       [31:0] sat_count_q;

  always_comb begin
    for (int i = 0; i < NumCounters; i++) csr_words[i] = u_csr.counter_q[i];
  end

  // Checks compare against the previous cycle only when both were out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checked_q <= 1'b0;
    else checked_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    clear_q            <= flush || cmd_start;
    csr_words_q        <= csr_words;
    nan_count_q        <= nan_count;
    subnormal_count_q  <= subnormal_count;
    suppressed_count_q <= suppressed_count;
    sat_count_q        <= sat_count;
  end

  function automatic logic holds_or_grows32(input logic [31:0] current,
                                            input logic [31:0] previous);
    return current >= previous && (previous != '1 || current == '1);
  endfunction

  function automatic logic holds_or_grows16(input logic [15:0] current,
                                            input logic [15:0] previous);
    return current >= previous && (previous != '1 || current == '1);
  endfunction

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A counter never wraps, and once at its maximum it stays there until the
  // next clear (command start, flush or reset).
  for (genvar i = 0; i < NumCounters; i++) begin : g_csr
    assert property (@(posedge clk) !rst_n || !checked_q || holds_or_grows32(
        csr_words[i], csr_words_q[i]
    ));
  end

  assert property (@(posedge clk) !rst_n || !checked_q || clear_q || holds_or_grows32(
      nan_count, nan_count_q
  ));
  assert property (@(posedge clk) !rst_n || !checked_q || clear_q || holds_or_grows32(
      subnormal_count, subnormal_count_q
  ));
  assert property (@(posedge clk) !rst_n || !checked_q || clear_q || holds_or_grows16(
      suppressed_count, suppressed_count_q
  ));
  assert property (@(posedge clk) !rst_n || !checked_q || clear_q || holds_or_grows32(
      sat_count, sat_count_q
  ));

endmodule
