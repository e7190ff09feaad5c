// ============================================================================
// fv_drain.sv : drain credit and shadow ownership proof harness
// ============================================================================
module fv_drain
  import cmx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic a_col_valid,
    input logic a_col_first,
    input logic a_col_last,
    input logic a_col_poison,
    input logic b_row_valid,
    input logic b_row_err,
    input logic dr_ready
);

  localparam int unsigned Dim = 8;
  localparam cmx_cfg_t Cfg = cmx_cfg(Dim);

  // ==========================================================================
  // Feed and array
  // ==========================================================================
  logic                         a_col_ready;
  logic                         b_row_ready;
  logic          [Dim-1:0][7:0] wf_a;
  logic          [Dim-1:0][7:0] wf_b;
  cmx_wf_flags_t [Dim-1:0]      wf_flags;
  logic                         drain_free;
  logic                         wf_launch;
  logic                         dr_valid;
  logic                         dr_last;
  cmx_desc_t                    cmd;

  assign cmd = '0;

  cmx_feed #(
      .Cfg(Cfg)
  ) u_feed (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cmd_start   (1'b0),
      .a_col_valid (a_col_valid),
      .a_col_ready (a_col_ready),
      .a_col_data  ('0),
      .a_col_first (a_col_first),
      .a_col_last  (a_col_last),
      .a_col_poison(a_col_poison),
      .b_row_valid (b_row_valid),
      .b_row_ready (b_row_ready),
      .b_row_data  ('0),
      .b_row_err   (b_row_err),
      .wf_a        (wf_a),
      .wf_b        (wf_b),
      .wf_flags    (wf_flags),
      .drain_free  (drain_free),
      .wf_launch   (wf_launch)
  );

  cmx_pe_array #(
      .Cfg(Cfg)
  ) u_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .wf_a      (wf_a),
      .wf_b      (wf_b),
      .wf_flags  (wf_flags),
      .drain_free(drain_free),
      .dr_valid  (dr_valid),
      .dr_ready  (dr_ready),
      .dr_acc    (),
      .dr_nan    (),
      .dr_row    (),
      .dr_last   (dr_last),
      .dr_poison ()
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Columns of one tile run from first to last. Columns may be offered in any
  // cycle around a flush, and the feed must hold them until the PEs have
  // taken it.
  logic in_tile_q;
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_tile_q <= 1'b0;
    else if (flush) in_tile_q <= 1'b0;
    else if (a_col_valid && a_col_ready) in_tile_q <= !a_col_last;
  end

  // Cycles since the last flush, saturating at 7
  logic [2:0] since_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_flush_q <= 3'd7;
    else if (flush) since_flush_q <= '0;
    else if (since_flush_q != 3'd7) since_flush_q <= since_flush_q + 1'b1;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n && a_col_valid) assume (a_col_first == !in_tile_q);
  end

  // ==========================================================================
  // Shadow ownership
  // ==========================================================================
  // A shadow is live from its capture until its value has shifted into the
  // PE below or out of the bottom row.
  localparam int unsigned GroupSize = 8;

  logic [Dim-1:0][Dim-1:0] live_q;
  logic [Dim-1:0][Dim-1:0] capture;
  logic [Dim-1:0][Dim-1:0] shift;
  logic                    flush_any;

  assign flush_any = u_array.flush_any;

  for (genvar row = 0; row < Dim; row++) begin : g_row
    for (genvar col = 0; col < Dim; col++) begin : g_col
      assign capture[row][col] = u_array.capture[row][col];
      assign shift[row][col]   = u_array.shift_group[row][col/GroupSize];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (flush_any) begin
      live_q <= '0;
    end else begin
      for (int row = 0; row < Dim; row++) begin
        for (int col = 0; col < Dim; col++) begin
          if (capture[row][col]) live_q[row][col] <= 1'b1;
          else if (shift[row][col]) live_q[row][col] <= (row == 0) ? 1'b0 : live_q[row-1][col];
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  for (genvar row = 0; row < Dim; row++) begin : g_check_row
    for (genvar col = 0; col < Dim; col++) begin : g_check_col
      assert property (@(posedge clk) !rst_n || flush_any || !capture[row][col] ||
                       (!live_q[row][col] && !shift[row][col]));
    end
  end

  // Every drained row is a captured row, and it always finds room in the
  // drain FIFO
  assert property (@(posedge clk) !rst_n || flush_any || !u_array.push_valid ||
                   (live_q[Dim-1] == '1 && u_array.push_ready));

  // No wavefront reaches the array before the PEs have taken a flush
  assert property (@(posedge clk) !rst_n || since_flush_q >= 3'(PeControlLatency) ||
                   wf_flags == '0);

endmodule
