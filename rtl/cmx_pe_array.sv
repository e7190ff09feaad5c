// ============================================================================
// cmx_pe_array.sv : PE grid with shadow drain
// ============================================================================
module cmx_pe_array
  import cmx_pkg::*;
#(
    parameter cmx_pkg::cmx_cfg_t Cfg = cmx_pkg::CmxCfgDefault
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               flush,
    // Only in_fmt is used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_desc_t                                          cmd,
    // verilator lint_on UNUSEDSIGNAL
    // wavefront in
    input  logic          [    Cfg.dim-1:0][              7:0] wf_a,
    input  logic          [    Cfg.dim-1:0][              7:0] wf_b,
    input  cmx_wf_flags_t [    Cfg.dim-1:0]                    wf_flags,
    output logic                                               drain_free,
    // drain out
    output logic                                               dr_valid,
    input  logic                                               dr_ready,
    output logic          [    Cfg.dim-1:0][Cfg.acc_width-1:0] dr_acc,
    output logic          [    Cfg.dim-1:0]                    dr_nan,
    output logic          [DimIdxWidth-1:0]                    dr_row,
    output logic                                               dr_last,
    output logic                                               dr_poison
);

  localparam int unsigned Dim = Cfg.dim;
  localparam int unsigned AccWidth = Cfg.acc_width;
  localparam int unsigned DrainDepth = 2;

  typedef struct packed {
    logic [Dim-1:0][AccWidth-1:0] acc;
    logic [Dim-1:0]               nan;
    logic [DimIdxWidth-1:0]       row;
    logic                         last;
    logic                         poison;
  } drain_row_t;

  // ==========================================================================
  // Row control registers
  // ==========================================================================
  logic [Dim-1:0] fp_row_q;
  logic [Dim-1:0] flush_row_q;
  logic [Dim-1:0] shift_row_q;
  logic           shift_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_row_q    <= '0;
      flush_row_q <= '0;
      shift_row_q <= '0;
    end else begin
      fp_row_q    <= {Dim{cmd.in_fmt == IN_E4_E4}};
      flush_row_q <= {Dim{flush}};
      shift_row_q <= {Dim{shift_d}};
    end
  end

  // ==========================================================================
  // PE grid
  // ==========================================================================
  // The right-edge and bottom-edge pass-through outputs leave the grid unread.
  // verilator lint_off UNUSEDSIGNAL
  logic          [         7:0] a_link     [  Dim][Dim+1];
  cmx_wf_flags_t                flags_link [  Dim][Dim+1];
  logic          [         7:0] b_link     [Dim+1][  Dim];
  // verilator lint_on UNUSEDSIGNAL
  logic          [AccWidth-1:0] shadow_link[Dim+1][  Dim];
  logic                         nan_link   [Dim+1][  Dim];
  logic                         capture    [  Dim][  Dim];

  for (genvar row = 0; row < Dim; row++) begin : g_row_edge
    assign a_link[row][0]     = wf_a[row];
    assign flags_link[row][0] = wf_flags[row];
  end

  for (genvar col = 0; col < Dim; col++) begin : g_col_edge
    assign b_link[0][col]      = wf_b[col];
    assign shadow_link[0][col] = '0;
    assign nan_link[0][col]    = 1'b0;
  end

  for (genvar row = 0; row < Dim; row++) begin : g_row
    for (genvar col = 0; col < Dim; col++) begin : g_col
      cmx_pe #(
          .Cfg(Cfg)
      ) u_pe (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (flush_row_q[row]),
          .fp_mode       (fp_row_q[row]),
          .a_in          (a_link[row][col]),
          .flags_in      (flags_link[row][col]),
          .b_in          (b_link[row][col]),
          .a_out         (a_link[row][col+1]),
          .flags_out     (flags_link[row][col+1]),
          .b_out         (b_link[row+1][col]),
          .shift         (shift_row_q[row]),
          .shadow_in     (shadow_link[row][col]),
          .shadow_nan_in (nan_link[row][col]),
          .shadow_out    (shadow_link[row+1][col]),
          .shadow_nan_out(nan_link[row+1][col]),
          .capture       (capture[row][col])
      );
    end
  end

  // ==========================================================================
  // Drain control
  // ==========================================================================
  logic                                  flush_q;
  logic                                  flush_any;
  logic                                  shift_q;
  logic                                  drain_start;
  logic       [         DimCntWidth-1:0] rows_to_shift;
  logic       [         DimCntWidth-1:0] rows_next;
  logic                                  poison_q;

  logic                                  push_ready;
  drain_row_t                            push_row;
  drain_row_t                            pop_row;
  logic                                  pop;
  logic                                  fifo_empty;
  logic                                  fifo_full;
  logic       [$clog2(DrainDepth+1)-1:0] fill;
  logic       [$clog2(DrainDepth+1)-1:0] fill_next;

  // The PEs see flush one cycle late, so the drain state is held clear for
  // that cycle too and a capture still in flight cannot start a drain.
  assign flush_any   = flush || flush_q;
  assign drain_start = capture[Dim-1][Dim-1];
  assign rows_next   = drain_start ? DimCntWidth'(Dim) : rows_to_shift - DimCntWidth'(shift_q);

  // Decide each shift a cycle early, so the enable leaves a flop before it
  // reaches the grid. Two FIFO entries then keep one row per cycle.
  assign pop         = dr_valid && dr_ready;
  assign fill_next   = fill + $bits(fill)'(shift_q) - $bits(fill)'(pop);
  assign shift_d     = !flush_any && (rows_next != '0) && (fill_next < $bits(fill)'(DrainDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= 1'b0;
      shift_q       <= 1'b0;
      rows_to_shift <= '0;
      poison_q      <= 1'b0;
      drain_free    <= 1'b0;
    end else begin
      flush_q    <= flush;
      shift_q    <= shift_d;
      drain_free <= !flush_any && pop && dr_last;
      if (flush_any) begin
        rows_to_shift <= '0;
        poison_q      <= 1'b0;
      end else begin
        rows_to_shift <= rows_next;
        if (wf_flags[0].valid && wf_flags[0].last) poison_q <= wf_flags[0].poison;
      end
    end
  end

  // ==========================================================================
  // Drain output
  // ==========================================================================
  for (genvar col = 0; col < Dim; col++) begin : g_drain
    assign push_row.acc[col] = shadow_link[Dim][col];
    assign push_row.nan[col] = nan_link[Dim][col];
  end

  assign push_row.row    = DimIdxWidth'(rows_to_shift - 1'b1);
  assign push_row.last   = (rows_to_shift == DimCntWidth'(1));
  assign push_row.poison = poison_q;

  cmx_fifo #(
      .data_t(drain_row_t),
      .Depth (DrainDepth)
  ) u_drain_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush_any),
      .push_valid(shift_q),
      .push_ready(push_ready),
      .push_data (push_row),
      .pop_valid (dr_valid),
      .pop_ready (dr_ready),
      .pop_data  (pop_row),
      .empty     (fifo_empty),
      .full      (fifo_full),
      .count     (fill)
  );

  assign dr_acc    = pop_row.acc;
  assign dr_nan    = pop_row.nan;
  assign dr_row    = pop_row.row;
  assign dr_last   = pop_row.last;
  assign dr_poison = pop_row.poison;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [Dim*Dim-1:0] capture_flat;
  logic [    Dim-1:0] wf_valid;
  logic               tile_held;

  for (genvar row = 0; row < Dim; row++) begin : g_wf_valid
    assign wf_valid[row] = wf_flags[row].valid;
  end

  for (genvar row = 0; row < Dim; row++) begin : g_capture_row
    for (genvar col = 0; col < Dim; col++) begin : g_capture_col
      assign capture_flat[row*Dim+col] = capture[row][col];
    end
  end

  // A tile is held from its first capture until its last row leaves the grid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tile_held <= 1'b0;
    else if (flush_any) tile_held <= 1'b0;
    else if (capture[0][0]) tile_held <= 1'b1;
    else if (shift_q && push_row.last) tile_held <= 1'b0;
  end

  initial
    assert (Dim == 8 || Dim == 16 || Dim == 32)
    else $fatal(1, "cmx_pe_array: Dim must be 8, 16 or 32");

  assert property (@(posedge clk) disable iff (!rst_n) !(capture[0][0] && tile_held))
  else $error("cmx_pe_array: next tile captured before the shadows drained");

  assert property (@(posedge clk) disable iff (!rst_n) (rows_to_shift != '0) |-> capture_flat == '0)
  else $error("cmx_pe_array: capture during drain overwrites a shadow");

  assert property (@(posedge clk) disable iff (!rst_n)
      drain_start |-> rows_to_shift == '0 && fifo_empty)
  else $error("cmx_pe_array: drain started with a tile still in the drain path");

  assert property (@(posedge clk) disable iff (!rst_n) shift_q |-> push_ready && !fifo_full)
  else $error("cmx_pe_array: drain FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) shift_q |-> rows_to_shift != '0)
  else $error("cmx_pe_array: shift without a captured tile");

  assert property (@(posedge clk) disable iff (!rst_n) shift_q |-> shift_row_q == {Dim{1'b1}})
  else $error("cmx_pe_array: row shift enables disagree");

  assert property (@(posedge clk) disable iff (!rst_n)
      dr_valid && !dr_ready && !flush |=> dr_valid && $stable(
      dr_row
  ) && $stable(
      dr_acc
  ) && $stable(
      dr_nan
  ) && $stable(
      dr_last
  ) && $stable(
      dr_poison
  ))
  else $error("cmx_pe_array: drain row withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n) flush_q |-> wf_valid == '0)
  else $error("cmx_pe_array: wavefront in the cycle after flush");

  assert property (@(posedge clk) disable iff (!rst_n) drain_free |=> !drain_free)
  else $error("cmx_pe_array: drain_free longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) drain_free |-> !tile_held)
  else $error("cmx_pe_array: drain credit returned with a tile still in the grid");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !dr_valid && !drain_free && !shift_q)
  else $error("cmx_pe_array: drain row during reset");
`endif

endmodule
