// ============================================================================
// tb_cmx_if.sv : testbench signals shared with the test environment
// ============================================================================
interface tb_cmx_if;
  import cmx_pkg::*;

  // clock and reset
  logic                   clk;
  logic                   rst_n;
  logic                   in_reset;
  longint unsigned        cycle;

  // AXI4-Lite master
  logic            [11:0] aw_addr;
  logic                   aw_valid;
  logic            [31:0] w_data;
  logic            [ 3:0] w_strb;
  logic                   w_valid;
  logic                   b_ready;
  logic            [11:0] ar_addr;
  logic                   ar_valid;
  logic                   r_ready;
  cmx_axil_rsp_t          axil_rsp;
  logic                   irq;

  // scratchpad ports
  logic                   rd_a_req_valid;
  logic                   rd_a_req_ready;
  cmx_rd_req_t            rd_a_req;
  logic                   rd_b_req_valid;
  logic                   rd_b_req_ready;
  cmx_rd_req_t            rd_b_req;
  logic                   wr_req_valid;
  logic                   wr_req_ready;
  cmx_wr_req_t            wr_req;

  // scratchpad settings
  int unsigned            rd_latency;
  int unsigned            stall_a_pct;
  int unsigned            stall_b_pct;
  int unsigned            wr_stall_pct;
  logic                   hold_a;
  logic                   hold_b;
  logic                   hold_wr;
  logic                   stray_a;
  logic                   stray_b;
  int unsigned            write_limit;

  // scratchpad statistics
  int unsigned            reads_a;
  int unsigned            reads_b;
  int unsigned            open_a;
  int unsigned            open_b;
  int unsigned            writes;
  int unsigned            strays_a;
  int unsigned            strays_b;

  // counter deposits
  logic                   deposit_valid;
  int unsigned            deposit_index;
  logic            [31:0] deposit_value;
endinterface
