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

  // Control reaches a PE through a root flop, a row copy and a group copy
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = Dim / GroupSize;
  localparam int unsigned ControlLatency = PeControlLatency;

  // One entry per cycle of decision-to-push latency, plus the one being popped
  localparam int unsigned DrainDepth = ControlLatency + 1;
  localparam int unsigned UsedWidth = $clog2(DrainDepth + 1);

  // Captures of the bottom row run one column per cycle, so this column
  // captures exactly ControlLatency - 1 cycles before PE(Dim-1, Dim-1).
  localparam int unsigned StartColumn = Dim - ControlLatency;

  typedef struct packed {
    logic [Dim-1:0][AccWidth-1:0] acc;
    logic [Dim-1:0]               nan;
    logic [DimIdxWidth-1:0]       row;
    logic                         last;
    logic                         poison;
  } drain_row_t;

  typedef struct packed {
    logic                   valid;
    logic [DimIdxWidth-1:0] row;
    logic                   last;
  } drain_step_t;

  // ==========================================================================
  // Control roots
  // ==========================================================================
  logic        [ControlLatency-1:0] flush_stage_q;
  drain_step_t [ControlLatency-1:0] drain_stage_q;
  drain_step_t                      drain_step;

  // Stages 1 and up are the control copies of the row and group levels.
  // They carry the keep attribute for the same reason as the copies.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_stage_q <= '0;
      drain_stage_q <= '0;
    end else begin
      flush_stage_q <= {flush_stage_q[ControlLatency-2:0], flush};
      drain_stage_q <= {drain_stage_q[ControlLatency-2:0], drain_step};
    end
  end

  // ==========================================================================
  // Row and group copies
  // ==========================================================================
  // Every copy has an always_ff of its own with a keep attribute. Yosys merges
  // flops that share an input, and without it each level would fold back into
  // one flop that drives the whole grid.
  logic flush_group[Dim][Groups];
  logic shift_group[Dim][Groups];

  for (genvar row = 0; row < Dim; row++) begin : g_row_copy
    logic flush_row_q;
    logic shift_row_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) flush_row_q <= 1'b0;
      else flush_row_q <= flush_stage_q[0];
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) shift_row_q <= 1'b0;
      else shift_row_q <= drain_stage_q[0].valid;
    end

    for (genvar group = 0; group < Groups; group++) begin : g_group_copy
      logic flush_group_q;
      logic shift_group_q;

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) flush_group_q <= 1'b0;
        else flush_group_q <= flush_row_q;
      end

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) shift_group_q <= 1'b0;
        else shift_group_q <= shift_row_q;
      end

      assign flush_group[row][group] = flush_group_q;
      assign shift_group[row][group] = shift_group_q;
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
          .flush         (flush_group[row][col/GroupSize]),
          .a_in          (a_link[row][col]),
          .flags_in      (flags_link[row][col]),
          .b_in          (b_link[row][col]),
          .a_out         (a_link[row][col+1]),
          .flags_out     (flags_link[row][col+1]),
          .b_out         (b_link[row+1][col]),
          .shift         (shift_group[row][col/GroupSize]),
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
  logic                         flush_any;
  logic                         drain_start;
  logic       [DimCntWidth-1:0] rows_left;
  logic       [DimCntWidth-1:0] rows_ready;
  logic       [  UsedWidth-1:0] drain_used;
  logic                         credit;
  logic                         shift_d;
  logic                         poison_q;

  logic                         push_valid;
  logic                         push_ready;
  drain_row_t                   push_row;
  drain_row_t                   pop_row;
  logic                         pop;
  logic                         fifo_empty;
  logic                         fifo_full;
  logic       [  UsedWidth-1:0] fill;

  // The PEs see flush ControlLatency cycles late. The drain state is held
  // clear until then, so a capture still in flight cannot start a drain.
  assign flush_any        = flush || (flush_stage_q != '0);
  assign drain_start      = capture[Dim-1][StartColumn];
  assign rows_ready       = drain_start ? DimCntWidth'(Dim) : rows_left;

  // A shift is decided ControlLatency cycles before its row is pushed, so
  // the credit counts rows in the FIFO and rows on their way to it.
  assign pop              = dr_valid && dr_ready;
  assign credit           = (drain_used != UsedWidth'(DrainDepth)) || pop;
  assign shift_d          = !flush_any && (rows_ready != '0) && credit;

  assign drain_step.valid = shift_d;
  assign drain_step.row   = DimIdxWidth'(rows_ready - 1'b1);
  assign drain_step.last  = (rows_ready == DimCntWidth'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_left  <= '0;
      drain_used <= '0;
      poison_q   <= 1'b0;
      drain_free <= 1'b0;
    end else begin
      drain_free <= !flush_any && pop && dr_last;
      if (flush_any) begin
        rows_left  <= '0;
        drain_used <= '0;
        poison_q   <= 1'b0;
      end else begin
        rows_left  <= rows_ready - DimCntWidth'(shift_d);
        drain_used <= drain_used + UsedWidth'(shift_d) - UsedWidth'(pop);
        if (wf_flags[0].valid && wf_flags[0].last) poison_q <= wf_flags[0].poison;
      end
    end
  end

  // ==========================================================================
  // Drain output
  // ==========================================================================
  // The FIFO is kept in flops. Its four entries are a full row wide each,
  // and a register-file macro of 32 or more words would stand mostly empty.
  for (genvar col = 0; col < Dim; col++) begin : g_drain
    assign push_row.acc[col] = shadow_link[Dim][col];
    assign push_row.nan[col] = nan_link[Dim][col];
  end

  assign push_valid      = drain_stage_q[ControlLatency-1].valid && !flush_any;
  assign push_row.row    = drain_stage_q[ControlLatency-1].row;
  assign push_row.last   = drain_stage_q[ControlLatency-1].last;
  assign push_row.poison = poison_q;

  cmx_fifo #(
      .data_t(drain_row_t),
      .Depth (DrainDepth)
  ) u_drain_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush_any),
      .push_valid(push_valid),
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
  logic [       Dim-1:0] wf_valid;
  logic [       Dim-1:0] flush_rows;
  logic [       Dim-1:0] shift_rows;
  logic [Dim*Groups-1:0] flush_groups;
  logic [Dim*Groups-1:0] shift_groups;
  logic [   UsedWidth:0] in_flight;
  logic                  tile_held;

  for (genvar row = 0; row < Dim; row++) begin : g_wf_valid
    assign wf_valid[row]   = wf_flags[row].valid;
    assign flush_rows[row] = g_row_copy[row].flush_row_q;
    assign shift_rows[row] = g_row_copy[row].shift_row_q;
  end

  for (genvar row = 0; row < Dim; row++) begin : g_group_flat
    for (genvar group = 0; group < Groups; group++) begin : g_group
      assign flush_groups[row*Groups+group] = flush_group[row][group];
      assign shift_groups[row*Groups+group] = shift_group[row][group];
    end
  end

  always_comb begin
    in_flight = ($bits(in_flight))'(fill);
    for (int stage = 0; stage < ControlLatency; stage++)
    in_flight += ($bits(in_flight))'(drain_stage_q[stage].valid);
  end

  // A tile is held from its first capture until its last row is pushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tile_held <= 1'b0;
    else if (flush_any) tile_held <= 1'b0;
    else if (capture[0][0]) tile_held <= 1'b1;
    else if (push_valid && push_row.last) tile_held <= 1'b0;
  end

  initial
    assert (Dim == 8 || Dim == 16 || Dim == 32)
    else $fatal(1, "cmx_pe_array: Dim must be 8, 16 or 32");

  initial
    assert (Dim % GroupSize == 0 && StartColumn < Dim)
    else $fatal(1, "cmx_pe_array: Dim must be a multiple of the group size");

  // Copies agree with their control stage
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_rows == {Dim{flush_stage_q[1]}} && shift_rows == {Dim{drain_stage_q[1].valid}})
  else $error("cmx_pe_array: row copies disagree");

  assert property (@(posedge clk) disable iff (!rst_n)
      flush_groups == {(Dim * Groups) {flush_stage_q[ControlLatency-1]}}
      && shift_groups == {(Dim * Groups) {drain_stage_q[ControlLatency-1].valid}})
  else $error("cmx_pe_array: group copies disagree");

  // Drain credit and FIFO
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready && !fifo_full)
  else $error("cmx_pe_array: drain FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) drain_used <= UsedWidth'(DrainDepth))
  else $error("cmx_pe_array: drain credit above the FIFO depth");

  assert property (@(posedge clk) disable iff (!rst_n) !flush_any |-> ($bits(
      in_flight
  ))'(drain_used) == in_flight)
  else $error("cmx_pe_array: drain credit lost or duplicated");

  // Tile order
  assert property (@(posedge clk) disable iff (!rst_n) !(capture[0][0] && tile_held))
  else $error("cmx_pe_array: next tile captured before the shadows drained");

  assert property (@(posedge clk) disable iff (!rst_n)
      drain_start && !flush_any |-> rows_left == '0 && drain_used == '0 && fifo_empty)
  else $error("cmx_pe_array: drain started with a tile still in the drain path");

  assert property (@(posedge clk) disable iff (!rst_n)
      drain_start && !flush_any |-> ##(ControlLatency - 1) (capture[Dim-1][Dim-1] || flush_any))
  else $error("cmx_pe_array: drain start not followed by the last capture");

  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> tile_held)
  else $error("cmx_pe_array: row pushed without a captured tile");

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

  // Flush
  assert property (@(posedge clk) disable iff (!rst_n) flush_stage_q != '0 |-> wf_valid == '0)
  else $error("cmx_pe_array: wavefront before the PEs have taken flush");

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

  assert property (@(posedge clk) clocked_q && !rst_n |-> !dr_valid && !drain_free
      && drain_stage_q == '0 && shift_groups == '0)
  else $error("cmx_pe_array: drain row during reset");
`endif

endmodule
