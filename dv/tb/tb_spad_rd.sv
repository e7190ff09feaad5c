// ============================================================================
// tb_spad_rd.sv : scratchpad read port model
// ============================================================================
module tb_spad_rd
  import cmx_pkg::*;
  import tb_common_pkg::*;
#(
    parameter int Port = PortA
) (
    input  logic        clk,
    input  logic        rst_n,
    // settings
    input  int unsigned latency,
    input  int unsigned stall_pct,
    input  logic        hold,
    input  logic        stray,
    // port
    input  logic        req_valid,
    output logic        req_ready,
    input  cmx_rd_req_t req,
    output logic        rsp_valid,
    output cmx_rd_rsp_t rsp,
    // statistics
    output int unsigned accepted,
    output int unsigned open_reads,
    output int unsigned strays
);

  // Consecutive random stalls stop at seven, which keeps the abort bound of
  // the specification applicable to every random run.
  localparam int unsigned MaxStallRun = 7;

  typedef struct {
    longint unsigned due;
    cmx_rd_rsp_t     rsp;
  } pending_t;

  pending_t        pending      [$];
  longint unsigned now;
  longint unsigned last_due;
  int unsigned     stall_run;
  logic            answer_valid;
  logic            quiet;

  // Unlike the other settings, stray acts in the cycle in which it is high,
  // so that a test can place a stray response in the first cycle after a
  // reset release. It is presented only while no read is open on the port.
  assign rsp_valid = answer_valid || (stray && quiet);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      req_ready    <= 1'b0;
      answer_valid <= 1'b0;
      quiet        <= 1'b1;
      rsp          <= '0;
      accepted     <= 0;
      open_reads   <= 0;
      strays       <= 0;
      stall_run    <= 0;
      last_due = 0;
      now      = 0;
    end else begin
      pending_t                entry;
      logic                    err;
      bit              [255:0] data;
      int unsigned             open_next;
      longint unsigned         lat;

      // strays of the cycle that ends here
      if (stray && quiet) strays <= strays + 1;

      // accept
      open_next = open_reads;
      if (req_valid && req_ready) begin
        cmx_spad_read_port(Port, int'(req.addr), data, err);
        if (err) data = random_beat();
        lat       = (latency == 0) ? 1 : latency;
        entry.due = (now + lat > last_due + 1) ? now + lat : last_due + 1;
        entry.rsp = '{err: err, data: data};
        last_due  = entry.due;
        pending.push_back(entry);
        accepted <= accepted + 1;
        open_next++;
      end

      // respond in order
      if (pending.size() != 0 && pending[0].due == now + 1) begin
        answer_valid <= 1'b1;
        quiet        <= 1'b0;
        rsp          <= pending[0].rsp;
        pending.pop_front();
        open_next--;
      end else begin
        answer_valid <= 1'b0;
        quiet        <= pending.size() == 0;
        rsp          <= '{err: 1'($urandom), data: random_beat()};
      end
      open_reads <= open_next;

      // stalls
      if (hold) begin
        req_ready <= 1'b0;
      end else if (stall_pct != 0 && stall_run < MaxStallRun && $urandom_range(
              99, 0
          ) < stall_pct) begin
        req_ready <= 1'b0;
        stall_run <= stall_run + 1;
      end else begin
        req_ready <= 1'b1;
        stall_run <= 0;
      end

      now = now + 1;
    end
  end

endmodule
