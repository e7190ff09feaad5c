// ============================================================================
// cmx_feed.sv : wavefront launch and skew lines
// ============================================================================
module cmx_feed #(
    parameter cmx_pkg::cmx_cfg_t Cfg = cmx_pkg::CmxCfgDefault
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      flush,
    input  logic                                      cmd_start,
    // Only in_fmt is used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_pkg::cmx_desc_t                        cmd,
    // verilator lint_on UNUSEDSIGNAL
    // A columns from cmx_stage_a
    input  logic                                      a_col_valid,
    output logic                                      a_col_ready,
    input  logic                   [Cfg.dim-1:0][7:0] a_col_data,
    input  logic                                      a_col_first,
    input  logic                                      a_col_last,
    input  logic                                      a_col_poison,
    // B rows from cmx_stage_b
    input  logic                                      b_row_valid,
    output logic                                      b_row_ready,
    input  logic                   [Cfg.dim-1:0][7:0] b_row_data,
    input  logic                                      b_row_err,
    // wavefronts to cmx_pe_array
    output logic                   [Cfg.dim-1:0][7:0] wf_a,
    output logic                   [Cfg.dim-1:0][7:0] wf_b,
    output cmx_pkg::cmx_wf_flags_t [Cfg.dim-1:0]      wf_flags,
    input  logic                                      drain_free,
    output logic                                      wf_launch
);

  import cmx_pkg::*;

  localparam int unsigned Dim = Cfg.dim;
  localparam int unsigned FlushLatency = PeControlLatency;

  // --------------------------------------------------------------------------
  // Launch hold after flush
  // --------------------------------------------------------------------------
  // The PEs take a flush FlushLatency cycles late and would remove a wavefront
  // that reached them sooner. A launch in the flush cycle is cleared from the
  // launch register, and launches are held for the FlushLatency - 1 cycles
  // after it. The hold is registered so that flush adds no path to the pops.
  logic [FlushLatency-3:0] flush_age_q;
  logic                    launch_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_age_q   <= '0;
      launch_hold_q <= 1'b0;
    end else begin
      flush_age_q   <= (FlushLatency - 2)'({flush_age_q, flush});
      launch_hold_q <= flush || flush_age_q != '0;
    end
  end

  // --------------------------------------------------------------------------
  // Launch decision
  // --------------------------------------------------------------------------
  logic drain_credit;
  logic may_launch;
  logic launch;
  logic tile_poison;
  logic poison_next;

  assign may_launch  = (!a_col_last || drain_credit) && !launch_hold_q;
  assign a_col_ready = b_row_valid && may_launch;
  assign b_row_ready = a_col_valid && may_launch;
  assign launch      = a_col_valid && b_row_valid && may_launch;
  assign poison_next = (!a_col_first && tile_poison) || a_col_poison || b_row_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_credit <= 1'b1;
      tile_poison  <= 1'b0;
    end else if (flush) begin
      drain_credit <= 1'b1;
      tile_poison  <= 1'b0;
    end else begin
      if (launch && a_col_last) drain_credit <= 1'b0;
      else if (drain_free) drain_credit <= 1'b1;
      if (launch) tile_poison <= poison_next;
    end
  end

  // --------------------------------------------------------------------------
  // Launch register
  // --------------------------------------------------------------------------
  cmx_wf_flags_t                launch_flags;
  logic          [Dim-1:0][7:0] launch_a;
  logic          [Dim-1:0][7:0] launch_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_flags <= '0;
    end else if (flush) begin
      launch_flags <= '0;
    end else begin
      launch_flags.valid  <= launch;
      launch_flags.first  <= launch && a_col_first;
      launch_flags.last   <= launch && a_col_last;
      launch_flags.poison <= launch && poison_next;
      launch_flags.fp     <= launch && cmd.in_fmt == IN_E4_E4;
    end
  end

  // Operands load every cycle so that the launch decision drives only the
  // flags and the pops. A bubble carries stale data with valid low.
  always_ff @(posedge clk) begin
    launch_a <= a_col_data;
    launch_b <= b_row_data;
  end

  assign wf_launch   = launch_flags.valid;

  // --------------------------------------------------------------------------
  // Skew lines
  // --------------------------------------------------------------------------
  assign wf_a[0]     = launch_a[0];
  assign wf_b[0]     = launch_b[0];
  assign wf_flags[0] = launch_flags;

  // Every row sees the same flags, only later, so one chain is tapped
  if (Dim > 1) begin : g_flag_chain
    cmx_wf_flags_t [Dim-2:0] flag_line;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flag_line <= '0;
      end else if (flush) begin
        flag_line <= '0;
      end else begin
        flag_line[0] <= launch_flags;
        for (int s = 1; s < Dim - 1; s++) flag_line[s] <= flag_line[s-1];
      end
    end

    for (genvar i = 1; i < Dim; i++) begin : g_tap
      assign wf_flags[i] = flag_line[i-1];
    end
  end

  for (genvar i = 1; i < Dim; i++) begin : g_skew
    logic [i-1:0][7:0] a_line;
    logic [i-1:0][7:0] b_line;

    always_ff @(posedge clk) begin
      a_line[0] <= launch_a[i];
      b_line[0] <= launch_b[i];
      for (int s = 1; s < i; s++) begin
        a_line[s] <= a_line[s-1];
        b_line[s] <= b_line[s-1];
      end
    end

    assign wf_a[i] = a_line[i-1];
    assign wf_b[i] = b_line[i-1];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) drain_free |-> !drain_credit)
  else $error("cmx_feed: drain credit above one");

  assert property (@(posedge clk) disable iff (!rst_n) launch && a_col_last |-> drain_credit)
  else $error("cmx_feed: last column launched without the drain credit");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (a_col_valid && a_col_ready) == (b_row_valid && b_row_ready))
  else $error("cmx_feed: A and B popped apart");

  assert property (@(posedge clk) disable iff (!rst_n) launch_flags.valid || launch_flags == '0)
  else $error("cmx_feed: flags set on a bubble");

  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_start |-> drain_credit && !drain_free && launch_flags == '0
                   && g_flag_chain.flag_line == '0)
  else $error("cmx_feed: command started with a wavefront in flight or the drain credit out");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk)
                   clocked_q && !rst_n |-> !wf_launch && !launch_flags.valid
                   && g_flag_chain.flag_line == '0)
  else $error("cmx_feed: wavefront during reset");

  // Flush gap, checked against a flush history of its own
  logic [FlushLatency-1:0] flush_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_past_q <= '0;
    else flush_past_q <= {flush_past_q[FlushLatency-2:0], flush};
  end

  initial
    assert (FlushLatency >= 3)
    else $fatal(1, "cmx_feed: the launch hold needs a flush latency of three or more");

  assert property (@(posedge clk) disable iff (!rst_n) flush_past_q != '0 |-> wf_flags == '0)
  else $error("cmx_feed: wavefront sent before the PEs have taken flush");
`endif

endmodule
