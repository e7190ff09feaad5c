// ============================================================================
// fv_rd_mux_quiet.sv : cmx_rd_mux drain time after halt proof harness
// ============================================================================
module fv_rd_mux_quiet #(
    parameter int unsigned MaxOutstanding = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       halt,
    input logic [1:0] req_valid,
    input logic       port_req_ready,
    input logic       port_rsp_valid
);

  localparam int unsigned NumReq = 2;
  localparam int unsigned AcceptStall = 8;
  localparam int unsigned ReadLatency = 32;
  localparam int unsigned PortQuiet = 3 * AcceptStall + ReadLatency + 2;
  localparam int unsigned PortOpen = MaxOutstanding + 1;

  typedef struct packed {logic [3:0] addr;} req_t;
  typedef struct packed {
    logic       err;
    logic [3:0] data;
  } rsp_t;

  req_t [NumReq-1:0] req;
  logic [NumReq-1:0] req_ready;
  logic              port_req_valid;
  logic              idle;
  rsp_t              port_rsp;

  assign req      = '0;
  assign port_rsp = '0;

  /* verilator lint_off PINCONNECTEMPTY */
  cmx_rd_mux #(
      .NumReq        (NumReq),
      .MaxOutstanding(MaxOutstanding),
      .rd_req_t      (req_t),
      .rd_rsp_t      (rsp_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req           (req),
      .rsp_valid     (),
      .rsp           (),
      .port_req_valid(port_req_valid),
      .port_req_ready(port_req_ready),
      .port_req      (),
      .port_rsp_valid(port_rsp_valid),
      .port_rsp      (port_rsp),
      .idle          (idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Halt stays high once raised. A requester then keeps only a request it
  // had already presented, until it is taken. The port takes a request
  // within AcceptStall cycles and answers each read, in order, within
  // ReadLatency cycles of taking it.
  localparam int unsigned SlotWidth = $clog2(PortOpen);

  logic                          init_q = 1'b1;
  logic                          halt_q;
  logic [NumReq-1:0]             held_q;
  logic [                   6:0] halt_age_q;
  logic [                   3:0] wait_q;
  logic [                   5:0] now_q;
  logic [PortOpen-1:0][     5:0] taken_q;
  logic [SlotWidth-1:0]          taken_wr_q;
  logic [SlotWidth-1:0]          taken_rd_q;
  logic [$clog2(PortOpen+1)-1:0] open_q;
  logic [                   5:0] oldest_age;

  assign oldest_age = now_q - taken_q[taken_rd_q];

  always_ff @(posedge clk) init_q <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q     <= 1'b0;
      held_q     <= '0;
      halt_age_q <= '0;
      wait_q     <= '0;
      now_q      <= '0;
      taken_wr_q <= '0;
      taken_rd_q <= '0;
      open_q     <= '0;
    end else begin
      halt_q <= halt;
      held_q <= req_valid & ~req_ready;
      if (halt && halt_age_q != '1) halt_age_q <= halt_age_q + 1'b1;
      wait_q <= (port_req_valid && !port_req_ready) ? wait_q + 1'b1 : '0;
      now_q  <= now_q + 1'b1;
      if (port_req_valid && port_req_ready) begin
        taken_wr_q <= (32'(taken_wr_q) == PortOpen - 1) ? '0 : taken_wr_q + 1'b1;
      end
      if (port_rsp_valid) begin
        taken_rd_q <= (32'(taken_rd_q) == PortOpen - 1) ? '0 : taken_rd_q + 1'b1;
      end
      open_q <= open_q + $bits(open_q)'(port_req_valid && port_req_ready) -
          $bits(open_q)'(port_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (port_req_valid && port_req_ready) taken_q[taken_wr_q] <= now_q;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n) begin
      assume (!halt_q || halt);
      if (halt) assume ((req_valid & ~held_q) == '0);
      assume (32'(wait_q) < AcceptStall - 1 || !port_req_valid || port_req_ready);
      assume (!port_rsp_valid || open_q != '0);
      assume (open_q == '0 || 32'(oldest_age) < ReadLatency || port_rsp_valid);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  assert property (@(posedge clk) !rst_n || 32'(open_q) <= MaxOutstanding);
  assert property (@(posedge clk) !rst_n || !halt || 32'(halt_age_q) < PortQuiet || idle);

endmodule
