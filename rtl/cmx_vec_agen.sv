// ============================================================================
// cmx_vec_agen.sv : vector row read address generator
// ============================================================================
module cmx_vec_agen
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg       = CmxVecCfgDefault,
    parameter type          rd_req_t  = cmx_rd_req_t,
    parameter bit           ParamLoad = 0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           flush,
    input  logic           halt,
    // Row jobs carry everything this unit needs.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_vec_desc_t  cmd,
    // verilator lint_on UNUSEDSIGNAL
    // row jobs
    input  logic           row_valid,
    output logic           row_ready,
    input  cmx_vec_row_t   row,
    // parameter load job
    input  logic           pload_valid,
    output logic           pload_ready,
    input  cmx_vec_pload_t pload,
    // read requests and their tags
    output logic           req_valid,
    input  logic           req_ready,
    output rd_req_t        req,
    output logic           tag_valid,
    input  logic           tag_ready,
    output cmx_vec_tag_t   tag,
    input  logic           credit_return,
    output logic           idle
);

  localparam int unsigned CreditWidth = $clog2(Cfg.rd_outstanding + 1);
  localparam logic [CreditWidth-1:0] CreditMax = CreditWidth'(Cfg.rd_outstanding);

  // ==========================================================================
  // Current job
  // ==========================================================================
  // A job is a row or the parameter load. Its reads go out one per cycle,
  // and the next job is loaded in the cycle the last one leaves, so rows of
  // one beat stream without a gap.
  logic                       job_valid_q;
  logic                       job_param_q;
  logic                       job_read_q;
  logic [      AddrWidth-1:0] addr_q;
  logic [VecBeatIdxWidth-1:0] beat_q;
  logic [VecBeatCntWidth-1:0] left_q;
  logic [    VecRowWidth-1:0] row_q;
  logic [  VecCountWidth-1:0] elems_q;
  logic                       skip_q;
  logic                       last_q;

  logic [    CreditWidth-1:0] open_q;
  logic                       credit_ok;
  logic                       job_final;
  logic                       read_fire;
  logic                       mark_fire;
  logic                       job_fire;
  logic                       job_free;
  logic                       take_pload;
  logic                       take_row;

  assign credit_ok = open_q < CreditMax;
  assign job_final = left_q == VecBeatCntWidth'(1) || !job_read_q;

  // Reads wait for a credit and a tag slot; a row without reads sends its
  // marker tag alone.
  assign req_valid = job_valid_q && job_read_q && !halt && credit_ok && tag_ready;
  assign read_fire = req_valid && req_ready;
  assign mark_fire = job_valid_q && !job_read_q && !halt && tag_ready;
  assign job_fire  = read_fire || mark_fire;
  assign job_free  = !job_valid_q || (job_fire && job_final);

  if (ParamLoad) begin : g_pload
    assign take_pload = job_free && !halt && pload_valid;
  end else begin : g_no_pload
    assign take_pload = 1'b0;
  end

  assign take_row    = job_free && !halt && !take_pload && row_valid;
  assign pload_ready = take_pload;
  assign row_ready   = take_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_param_q <= 1'b0;
      job_read_q  <= 1'b0;
      addr_q      <= '0;
      beat_q      <= '0;
      left_q      <= '0;
      row_q       <= '0;
      elems_q     <= '0;
      skip_q      <= 1'b0;
      last_q      <= 1'b0;
    end else if (flush) begin
      job_valid_q <= 1'b0;
    end else if (take_pload) begin
      job_valid_q <= 1'b1;
      job_param_q <= 1'b1;
      job_read_q  <= 1'b1;
      addr_q      <= pload.addr;
      beat_q      <= '0;
      left_q      <= pload.beta ? pload.beats << 1 : pload.beats;
      row_q       <= '0;
      elems_q     <= '0;
      skip_q      <= 1'b0;
      last_q      <= 1'b0;
    end else if (take_row) begin
      job_valid_q <= 1'b1;
      job_param_q <= 1'b0;
      job_read_q  <= !row.skip && row.beats != '0;
      addr_q      <= row.addr;
      beat_q      <= '0;
      left_q      <= row.beats;
      row_q       <= row.row;
      elems_q     <= row.elems;
      skip_q      <= row.skip;
      last_q      <= row.last;
    end else if (job_fire) begin
      if (job_final) job_valid_q <= 1'b0;
      addr_q <= addr_q + 1'b1;
      beat_q <= beat_q + 1'b1;
      left_q <= left_q - 1'b1;
    end
  end

  // ==========================================================================
  // Request and tag
  // ==========================================================================
  always_comb begin
    req      = '0;
    req.addr = addr_q;
  end

  always_comb begin
    tag          = '0;
    tag.read     = job_read_q;
    tag.param    = job_param_q;
    tag.row      = row_q;
    tag.beat     = beat_q;
    tag.elems    = elems_q;
    tag.first    = beat_q == '0;
    tag.last     = job_final;
    tag.skip     = skip_q;
    tag.cmd_last = last_q && job_final && !job_param_q;
  end

  assign tag_valid = job_fire;

  // ==========================================================================
  // Read credits
  // ==========================================================================
  // A credit is held from the acceptance of a read until its response
  // leaves the response FIFO, so the FIFO can never overflow.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else if (flush) open_q <= '0;
    else if (read_fire && !credit_return) open_q <= open_q + 1'b1;
    else if (!read_fire && credit_return) open_q <= open_q - 1'b1;
  end

  assign idle = !job_valid_q && open_q == '0;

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

  assert property (@(posedge clk) clocked_q && !rst_n |-> !req_valid && !tag_valid)
  else $error("cmx_vec_agen: request or tag during reset");

  assert property (@(posedge clk) disable iff (!rst_n) open_q <= CreditMax)
  else $error("cmx_vec_agen: more reads open or buffered than credits");

  assert property (@(posedge clk) disable iff (!rst_n) credit_return |-> open_q != '0 || flush)
  else $error("cmx_vec_agen: credit returned with no read open");

  assert property (@(posedge clk) disable iff (!rst_n) tag_valid |-> tag_ready)
  else $error("cmx_vec_agen: tag pushed into a full tag FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) halt |-> !req_valid && !tag_valid)
  else $error("cmx_vec_agen: request presented while halted");

  assert property (@(posedge clk) disable iff (!rst_n) !(take_row && take_pload))
  else $error("cmx_vec_agen: row and parameter load taken together");

  assert property (@(posedge clk) disable iff (!rst_n) take_row |-> row.skip || row.beats != '0 ||
                   row.elems == '0)
  else $error("cmx_vec_agen: row with elements but no beats to read");

  assert property (@(posedge clk) disable iff (!rst_n) job_valid_q && job_read_q |-> left_q != '0)
  else $error("cmx_vec_agen: reading job with no beats left");

  if (!ParamLoad) begin : g_no_pload_assert
    assert property (@(posedge clk) disable iff (!rst_n) !pload_valid)
    else $error("cmx_vec_agen: parameter load sent to an address generator without one");
  end
`endif

endmodule
