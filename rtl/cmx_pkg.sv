// ============================================================================
// cmx_pkg.sv : Coot-MXE shared types and constants
// ============================================================================
package cmx_pkg;

  // ==========================================================================
  // Scratchpad geometry
  // ==========================================================================
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatBits = 8 * BeatBytes;
  localparam int unsigned AddrWidth = 16;
  localparam int unsigned StrbWidth = BeatBytes;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  typedef struct packed {
    int unsigned dim;             // array rows and columns (8, 16 or 32)
    int unsigned spad_beats;      // scratchpad size in beats
    int unsigned ring_entries;    // command ring slots
    int unsigned acc_width;       // accumulator bits
    int unsigned rd_outstanding;  // open reads per read port
    int unsigned token_depth;     // tile token FIFO entries
    int unsigned b_fifo_depth;    // B row FIFO entries
    int unsigned a_slots;         // transpose buffer chunk slots
  } cmx_cfg_t;

  localparam cmx_cfg_t CmxCfgDefault = '{
      dim: 32,
      spad_beats: 65536,
      ring_entries: 64,
      acc_width: 54,
      rd_outstanding: 32,
      token_depth: 4,
      b_fifo_depth: 32,
      a_slots: 3
  };

  function automatic cmx_cfg_t cmx_cfg(input int unsigned dim);
    cmx_cfg_t cfg;
    cfg     = CmxCfgDefault;
    cfg.dim = dim;
    return cfg;
  endfunction

  // Largest DIM the field widths below are sized for
  localparam int unsigned DimMax = 32;
  localparam int unsigned DimCntWidth = 6;  // counts 0..DimMax
  localparam int unsigned DimIdxWidth = 5;  // indexes 0..DimMax-1

  // Cycles from the array's control root to the PEs
  localparam int unsigned PeControlLatency = 3;

  // ==========================================================================
  // Command limits
  // ==========================================================================
  localparam int unsigned MaxMN = 4096;
  localparam int unsigned MaxK = 65536;
  localparam int unsigned MaxConvImage = 4096;  // H, W, OW and C
  localparam int unsigned MaxKernel = 7;
  localparam int unsigned MaxConvStride = 4;
  localparam int unsigned MaxDilation = 4;
  localparam int unsigned MaxPad = 7;

  localparam int unsigned DimFieldWidth = 13;
  localparam int unsigned KFieldWidth = 17;
  localparam int unsigned StrideWidth = 12;
  localparam int unsigned SmallFieldWidth = 3;
  localparam int unsigned ClampWidth = 16;

  // ==========================================================================
  // Descriptor encodings
  // ==========================================================================
  typedef enum logic [3:0] {
    OP_GEMM = 4'h1,
    OP_CONV = 4'h2
  } cmx_opcode_e;

  typedef enum logic [1:0] {
    IN_I8_I8 = 2'd0,
    IN_I8_I4 = 2'd1,
    IN_E4_E4 = 2'd2
  } cmx_in_fmt_e;

  typedef enum logic [1:0] {
    OUT_I8   = 2'd0,
    OUT_E4M3 = 2'd1,
    OUT_BF16 = 2'd2,
    OUT_FP32 = 2'd3
  } cmx_out_fmt_e;

  typedef enum logic {
    NAN_PROPAGATE = 1'b0,
    NAN_ZERO      = 1'b1
  } cmx_nan_policy_e;

  // ==========================================================================
  // Descriptor layout, word 7 down to word 0
  // ==========================================================================
  typedef struct packed {
    logic [14:0] reserved;
    logic [16:0] k;
  } cmx_desc_w2_gemm_t;

  typedef struct packed {
    logic [2:0]  reserved_hi;
    logic [12:0] ow;
    logic [2:0]  reserved_lo;
    logic [12:0] ch;
  } cmx_desc_w2_conv_t;

  typedef union packed {
    cmx_desc_w2_gemm_t gemm;
    cmx_desc_w2_conv_t conv;
  } cmx_desc_w2_t;

  typedef struct packed {
    // word 7
    logic [15:0]  clamp_hi;
    logic [15:0]  clamp_lo;
    // word 6
    logic         reserved_w6_hi;
    logic [2:0]   kw;
    logic [11:0]  b_stride;
    logic         reserved_w6_lo;
    logic [2:0]   kh;
    logic [11:0]  a_stride;
    // word 5
    logic [15:0]  p_base;
    logic [15:0]  c_base;
    // word 4
    logic [15:0]  b_base;
    logic [15:0]  a_base;
    // word 3
    logic [2:0]   pad_left;
    logic [12:0]  width;
    logic [2:0]   pad_top;
    logic [12:0]  height;
    // word 2
    cmx_desc_w2_t w2;
    // word 1
    logic [2:0]   dilation;
    logic [12:0]  n;
    logic [2:0]   conv_stride;
    logic [12:0]  m;
    // word 0
    logic [3:0]   reserved_w0_hi;
    logic [11:0]  c_stride;
    logic [2:0]   reserved_w0_lo;
    logic         clamp_hi_en;
    logic         clamp_lo_en;
    logic         irq_en;
    logic         in_place;
    logic         nan_policy;
    logic [1:0]   out_fmt;
    logic [1:0]   in_fmt;
    logic [3:0]   opcode;
  } cmx_desc_t;

  localparam int unsigned DescBits = $bits(cmx_desc_t);

  // Reserved bits for each opcode, word 7 in the top 32 bits
  localparam logic [255:0] RsvdMaskGemm = {
    32'h0000_0000,  // word 7
    32'hF000_F000,  // word 6: kw, kh and their spare bits
    32'h0000_0000,  // word 5
    32'h0000_0000,  // word 4
    32'hFFFF_FFFF,  // word 3: whole word unused
    32'hFFFE_0000,  // word 2: above k
    32'hE000_E000,  // word 1: dilation and conv_stride unused
    32'hF000_E000  // word 0
  };
  localparam logic [255:0] RsvdMaskConv = {
    32'h0000_0000,  // word 7
    32'h8000_8000,  // word 6
    32'h0000_0000,  // word 5
    32'h0000_0000,  // word 4
    32'h0000_0000,  // word 3
    32'hE000_E000,  // word 2
    32'h0000_0000,  // word 1
    32'hF000_E000  // word 0
  };

  // ==========================================================================
  // Command status
  // ==========================================================================
  typedef enum logic [7:0] {
    ST_OK              = 8'h00,
    ST_READ_ERROR      = 8'h01,
    ST_DESC_READ_ERROR = 8'h02,
    ST_ABORTED         = 8'h03,
    ST_BAD_OPCODE      = 8'h10,
    ST_BAD_FORMAT      = 8'h11,
    ST_BAD_RESERVED    = 8'h12,
    ST_BAD_DIM         = 8'h13,
    ST_BAD_REGION      = 8'h14,
    ST_BAD_OVERLAP     = 8'h15
  } cmx_status_e;

  // Status entry flag bits
  localparam int unsigned FlagNanZeroed = 0;
  localparam int unsigned FlagNanOut = 1;
  localparam int unsigned FlagSaturated = 2;
  localparam int unsigned FlagSuppressed = 3;

  typedef struct packed {
    logic [31:0] sat_count;
    logic [31:0] subnormal_count;
    logic [31:0] nan_count;
    logic [15:0] suppressed;
    logic [7:0]  flags;
    logic [7:0]  code;
  } cmx_status_entry_t;

  // ==========================================================================
  // Scratchpad port payloads
  // ==========================================================================
  typedef struct packed {logic [AddrWidth-1:0] addr;} cmx_rd_req_t;

  typedef struct packed {
    logic                err;
    logic [BeatBits-1:0] data;
  } cmx_rd_rsp_t;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [StrbWidth-1:0] strb;
    logic [BeatBits-1:0]  data;
  } cmx_wr_req_t;

  // ==========================================================================
  // AXI4-Lite slave payloads
  // ==========================================================================
  localparam int unsigned AxilAddrWidth = 12;
  localparam int unsigned AxilDataWidth = 32;

  typedef struct packed {
    logic [AxilAddrWidth-1:0]   aw_addr;
    logic [2:0]                 aw_prot;
    logic                       aw_valid;
    logic [AxilDataWidth-1:0]   w_data;
    logic [AxilDataWidth/8-1:0] w_strb;
    logic                       w_valid;
    logic                       b_ready;
    logic [AxilAddrWidth-1:0]   ar_addr;
    logic [2:0]                 ar_prot;
    logic                       ar_valid;
    logic                       r_ready;
  } cmx_axil_req_t;

  typedef struct packed {
    logic                     aw_ready;
    logic                     w_ready;
    logic [1:0]               b_resp;
    logic                     b_valid;
    logic                     ar_ready;
    logic [AxilDataWidth-1:0] r_data;
    logic [1:0]               r_resp;
    logic                     r_valid;
  } cmx_axil_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegRingBase = 12'h010;
  localparam logic [11:0] RegRingHead = 12'h014;
  localparam logic [11:0] RegRingTail = 12'h018;
  localparam logic [11:0] RegIntStatus = 12'h020;
  localparam logic [11:0] RegIntEnable = 12'h024;
  localparam logic [11:0] RegCntCommands = 12'h040;
  localparam logic [11:0] RegCntErrors = 12'h044;
  localparam logic [11:0] RegCntNans = 12'h048;
  localparam logic [11:0] RegCntSubnormals = 12'h04C;
  localparam logic [11:0] RegCntSaturations = 12'h050;
  localparam logic [11:0] RegCntSuppressed = 12'h054;
  localparam logic [11:0] RegCntBusyCycles = 12'h058;
  localparam logic [11:0] RegCntWavefronts = 12'h05C;
  localparam logic [11:0] RegStatusTable = 12'h800;

  localparam logic [31:0] CmxIdValue = 32'h434D_5801;

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlAbortBit = 1;

  localparam int unsigned IntCmdDone = 0;
  localparam int unsigned IntCmdError = 1;
  localparam int unsigned IntAbortDone = 2;
  localparam int unsigned IntDoorbellError = 3;
  localparam int unsigned IntCauses = 4;

  localparam int unsigned RingIdxWidth = 7;  // slot index plus wrap bit

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================

  // Tile token, pushed by the sequencer to the A, B and output FIFOs
  typedef struct packed {
    logic [12:0]            m0;
    logic [12:0]            n0;
    logic [DimCntWidth-1:0] rows;
    logic [DimCntWidth-1:0] cols;
    logic                   pset;
    logic                   first_col;
    logic                   last_col;
    logic                   last_cmd;
  } cmx_tile_t;

  localparam int unsigned ASlotWidth = 2;

  // A entry, one per row of a chunk, pushed by cmx_agen_a into cmx_stage_a
  typedef struct packed {
    logic                   read;
    logic [ASlotWidth-1:0]  slot;
    logic [DimIdxWidth-1:0] row;
    logic [5:0]             width;
    logic                   first;
    logic                   last;
  } cmx_a_entry_t;

  // B entry, one per read, pushed by cmx_agen_b into cmx_stage_b
  typedef struct packed {
    logic                   param;
    logic                   pset;
    logic [2:0]             pbeat;
    logic [5:0]             lane;
    logic [DimCntWidth-1:0] cols;
  } cmx_b_entry_t;

  // Wavefront flags, skewed with row i of A
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic poison;
    logic fp;
  } cmx_wf_flags_t;

  // Parameter beat written into a set of cmx_post
  typedef struct packed {
    logic                pset;
    logic [2:0]          pbeat;
    logic                err;
    logic [BeatBits-1:0] data;
  } cmx_param_wr_t;

  // Parameter record of one output channel
  typedef struct packed {
    logic [7:0]  reserved;
    logic [7:0]  shift;
    logic [15:0] scale;
    logic [31:0] bias;
  } cmx_param_t;

  // Counter add that stops at the maximum instead of wrapping
  function automatic logic [31:0] cmx_add_saturate(input logic [31:0] count,
                                                   input logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // Output bytes per element
  function automatic logic [2:0] cmx_out_bytes(input logic [1:0] out_fmt);
    unique case (out_fmt)
      OUT_I8, OUT_E4M3: return 3'd1;
      OUT_BF16: return 3'd2;
      default: return 3'd4;
    endcase
  endfunction

endpackage
