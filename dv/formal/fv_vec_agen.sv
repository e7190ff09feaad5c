// ============================================================================
// fv_vec_agen.sv : vector read credit proof harness
// ============================================================================
module fv_vec_agen
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter bit          PortB         = 1'b0,
    parameter int unsigned RdOutstanding = 4,
    parameter int unsigned RspDepth      = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic           flush,
    input logic           halt,
    input logic           row_valid,
    input cmx_vec_row_t   row,
    input logic           pload_valid,
    input cmx_vec_pload_t pload,
    input logic           tag_ready,
    input logic           desc_req_valid,
    input logic           port_req_ready,
    input logic           port_rsp_valid,
    input logic           port_rsp_err,
    input logic           beat_ready
);

  localparam cmx_vec_cfg_t Cfg = '{
      lanes: VecLanes,
      spad_beats: CmxVecCfgDefault.spad_beats,
      ring_entries: CmxVecCfgDefault.ring_entries,
      rd_outstanding: RdOutstanding,
      rsp_depth: RspDepth,
      stats_slots: CmxVecCfgDefault.stats_slots,
      out_depth: CmxVecCfgDefault.out_depth,
      param_channels: CmxVecCfgDefault.param_channels
  };
  localparam int unsigned NumReq = PortB ? 1 : 2;
  localparam int unsigned AgenIdx = NumReq - 1;
  localparam int unsigned CountWidth = 8;

  typedef logic [CountWidth-1:0] count_t;

  // Response data plays no part in the credits, so it is one bit wide
  typedef struct packed {
    logic err;
    logic data;
  } rsp_t;

  // ==========================================================================
  // Address generator
  // ==========================================================================
  logic         row_ready;
  logic         pload_ready;
  logic         agen_req_valid;
  logic         agen_req_ready;
  cmx_rd_req_t  agen_req;
  logic         tag_valid;
  cmx_vec_tag_t tag;
  logic         credit_return;
  logic         agen_idle;

  cmx_vec_agen #(
      .Cfg      (Cfg),
      .rd_req_t (cmx_rd_req_t),
      .ParamLoad(PortB)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .halt         (halt),
      .cmd          ('0),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row          (row),
      .pload_valid  (PortB && pload_valid),
      .pload_ready  (pload_ready),
      .pload        (pload),
      .req_valid    (agen_req_valid),
      .req_ready    (agen_req_ready),
      .req          (agen_req),
      .tag_valid    (tag_valid),
      .tag_ready    (tag_ready),
      .tag          (tag),
      .credit_return(credit_return),
      .idle         (agen_idle)
  );

  // ==========================================================================
  // Read port
  // ==========================================================================
  // Port A puts the descriptor reads ahead of the generator, as the top
  // level does. The port takes and answers reads at any time and may answer
  // with no read open, which the mux drops.
  logic        [NumReq-1:0] mux_req_valid;
  logic        [NumReq-1:0] mux_req_ready;
  cmx_rd_req_t [NumReq-1:0] mux_req;
  logic        [NumReq-1:0] mux_rsp_valid;
  rsp_t                     mux_rsp;
  logic                     port_req_valid;
  cmx_rd_req_t              port_req;
  rsp_t                     port_rsp;
  logic                     port_idle;

  if (PortB) begin : g_port_b
    assign mux_req_valid = agen_req_valid;
    assign mux_req       = agen_req;
  end else begin : g_port_a
    assign mux_req_valid = {agen_req_valid, desc_req_valid};
    assign mux_req       = {agen_req, cmx_rd_req_t'('0)};
  end

  assign agen_req_ready = mux_req_ready[AgenIdx];
  assign port_rsp.err   = port_rsp_err;
  assign port_rsp.data  = 1'b0;

  cmx_rd_mux #(
      .NumReq        (NumReq),
      .MaxOutstanding(RdOutstanding),
      .rd_req_t      (cmx_rd_req_t),
      .rd_rsp_t      (rsp_t)
  ) u_rd_mux (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (mux_req_valid),
      .req_ready     (mux_req_ready),
      .req           (mux_req),
      .rsp_valid     (mux_rsp_valid),
      .rsp           (mux_rsp),
      .port_req_valid(port_req_valid),
      .port_req_ready(port_req_ready),
      .port_req      (port_req),
      .port_rsp_valid(port_rsp_valid),
      .port_rsp      (port_rsp),
      .idle          (port_idle)
  );

  // ==========================================================================
  // Response FIFO
  // ==========================================================================
  logic                          rsp_push;
  logic                          rsp_push_ready;
  logic                          beat_valid;
  rsp_t                          beat;
  logic                          fifo_empty;
  logic                          fifo_full;
  logic [$clog2(RspDepth+1)-1:0] fifo_count;

  assign rsp_push = mux_rsp_valid[AgenIdx];

  cmx_ram_fifo #(
      .data_t(rsp_t),
      .Depth (RspDepth)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(rsp_push),
      .push_ready(rsp_push_ready),
      .push_data (mux_rsp),
      .pop_valid (beat_valid),
      .pop_ready (beat_ready),
      .pop_data  (beat),
      .empty     (fifo_empty),
      .full      (fifo_full),
      .count     (fifo_count)
  );

  assign credit_return = beat_valid && beat_ready;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The ring flushes only under halt, once the read port reports idle
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n && flush) assume (halt && port_idle);
  end

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  // Reads of the generator taken by the mux and not yet answered, and
  // answers routed to the generator and not yet popped
  count_t reads_open;
  count_t beats_queued;
  logic   read_taken;
  logic   flushed_q;

  assign read_taken = agen_req_valid && agen_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open   <= '0;
      beats_queued <= '0;
      flushed_q    <= 1'b0;
    end else if (flush) begin
      reads_open   <= '0;
      beats_queued <= '0;
      flushed_q    <= 1'b1;
    end else begin
      reads_open   <= reads_open + count_t'(read_taken) - count_t'(rsp_push);
      beats_queued <= beats_queued + count_t'(rsp_push) - count_t'(credit_return);
      flushed_q    <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Open reads and buffered beats never pass the credits
  assert property (@(posedge clk) !rst_n || reads_open + beats_queued <= count_t'(RdOutstanding));

  // No response is lost at a full FIFO
  assert property (@(posedge clk) !rst_n || !rsp_push || rsp_push_ready);

  // The credit count is exactly what is out, so no credit leaks
  assert property (@(posedge clk) !rst_n || count_t'(u_dut.open_q) == reads_open + beats_queued);

  // A flush finds no read open and returns every credit
  assert property (@(posedge clk) !rst_n || !flush || reads_open == '0);
  assert property (@(posedge clk) !rst_n || !flushed_q ||
                   (u_dut.open_q == '0 && fifo_empty && !beat_valid));

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The reads open of the generator are those the mux has counted and not
  // yet answered, plus an answer in its output register. The mux counts a
  // read from acceptance, so its request and skid registers are inside its
  // count, and the response FIFO's RAM words, pending read and output stage
  // add up to its fill.
  localparam int unsigned OpenWidth = $clog2(RdOutstanding + 1);

  count_t mux_open;

  if (PortB) begin : g_open_b
    assign mux_open = count_t'(u_rd_mux.open_count);
  end else begin : g_open_a
    always_comb begin
      mux_open = '0;
      for (int i = 0; i < RdOutstanding; i++) begin
        automatic
        int unsigned
        slot = (int'(u_rd_mux.gen_route.u_idx_fifo.rd_ptr) + i) % RdOutstanding;
        if (i < int'(u_rd_mux.gen_route.u_idx_fifo.fill) &&
            u_rd_mux.gen_route.u_idx_fifo.mem[slot] == 1'b1) begin
          mux_open += 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (u_rd_mux.gen_route.u_idx_fifo.fill == u_rd_mux.open_count);
        assert (int'(u_rd_mux.gen_route.u_idx_fifo.wr_ptr) ==
                (int'(u_rd_mux.gen_route.u_idx_fifo.rd_ptr) +
                 int'(u_rd_mux.gen_route.u_idx_fifo.fill)) % RdOutstanding);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_dut.open_q <= RdOutstanding);
      assert (u_rd_mux.open_count <= OpenWidth'(RdOutstanding));
      assert (!u_rd_mux.skid_valid || u_rd_mux.out_valid);
      assert (OpenWidth'(u_rd_mux.out_valid) + OpenWidth'(u_rd_mux.skid_valid) <=
              u_rd_mux.open_count);
      assert (reads_open == mux_open + count_t'(u_rd_mux.rsp_valid_q[AgenIdx]));
      assert (count_t'(fifo_count) == beats_queued);
      assert (int'(u_rsp_fifo.fill) == int'(u_rsp_fifo.ram_fill) + int'(u_rsp_fifo.read_pending) +
              int'(u_rsp_fifo.stage_fill));
      assert (u_rsp_fifo.fill <= RspDepth && u_rsp_fifo.ram_fill <= RspDepth);
      assert (u_rsp_fifo.stage_fill + u_rsp_fifo.read_pending <= 2);
    end
  end

endmodule
