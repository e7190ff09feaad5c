// ============================================================================
// cmx_vec_pkg.sv : vector unit types and constants
// ============================================================================
package cmx_vec_pkg;

  import cmx_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  typedef struct packed {
    int unsigned lanes;           // statistics and output lanes
    int unsigned spad_beats;      // scratchpad size in beats
    int unsigned ring_entries;    // command ring slots
    int unsigned rd_outstanding;  // reads open or buffered per read port
    int unsigned rsp_depth;       // response FIFO beats per read port
    int unsigned stats_slots;     // statistics FIFO rows
    int unsigned out_depth;       // output buffer slices
    int unsigned param_channels;  // gamma and beta channels
  } cmx_vec_cfg_t;

  localparam cmx_vec_cfg_t CmxVecCfgDefault = '{
      lanes: 16,
      spad_beats: 65536,
      ring_entries: 64,
      rd_outstanding: 32,
      rsp_depth: 32,
      stats_slots: 64,
      out_depth: 32,
      param_channels: 8192
  };

  localparam int unsigned VecLanes = 16;

  // ==========================================================================
  // Command limits
  // ==========================================================================
  localparam int unsigned VecMaxRows = 65536;
  localparam int unsigned VecMaxLenSoftmax = 65536;
  localparam int unsigned VecMaxLenNorm = 8192;

  localparam int unsigned VecCountWidth = 17;  // counts 0..65536
  localparam int unsigned VecRowWidth = 16;  // indexes 0..65535
  localparam int unsigned VecBeatIdxWidth = 13;  // beat of a row, 0..8191
  localparam int unsigned VecBeatCntWidth = 14;  // beats of a row, 0..8192
  localparam int unsigned VecSliceIdxWidth = 13;  // slice of a row, 0..8191
  localparam int unsigned MaskOffsetWidth = 18;

  // ==========================================================================
  // Descriptor encodings
  // ==========================================================================
  typedef enum logic [3:0] {
    VOP_SOFTMAX   = 4'h1,
    VOP_LAYERNORM = 4'h2,
    VOP_RMSNORM   = 4'h3
  } cmx_vec_opcode_e;

  typedef enum logic [1:0] {
    VFMT_FP32 = 2'd0,
    VFMT_BF16 = 2'd1,
    VFMT_E4M3 = 2'd2
  } cmx_vec_fmt_e;

  // ==========================================================================
  // Descriptor layout, word 7 down to word 0
  // ==========================================================================
  typedef struct packed {
    // word 7
    logic [31:0]                eps;
    // word 6
    logic [31:0]                scale;
    // word 5
    logic [15:0]                reserved_w5;
    logic [15:0]                p_base;
    // word 4
    logic [15:0]                y_stride;
    logic [15:0]                y_base;
    // word 3
    logic [15:0]                x_stride;
    logic [15:0]                x_base;
    // word 2
    logic [14:0]                reserved_w2;
    logic [VecCountWidth-1:0]   len;
    // word 1
    logic [14:0]                reserved_w1;
    logic [VecCountWidth-1:0]   rows;
    // word 0
    logic [MaskOffsetWidth-1:0] mask_offset;
    logic [1:0]                 reserved_w0;
    logic                       causal;
    logic                       irq_en;
    logic                       in_place;
    logic                       nan_policy;
    logic [1:0]                 out_fmt;
    logic [1:0]                 in_fmt;
    logic [3:0]                 opcode;
  } cmx_vec_desc_t;

  // Reserved bits for every opcode, word 7 in the top 32 bits
  localparam logic [255:0] VecRsvdMaskCommon = {
    32'h0000_0000,  // word 7
    32'h0000_0000,  // word 6
    32'hFFFF_0000,  // word 5: above p_base
    32'h0000_0000,  // word 4
    32'h0000_0000,  // word 3
    32'hFFFE_0000,  // word 2: above len
    32'hFFFE_0000,  // word 1: above rows
    32'h0000_3000  // word 0: between causal and mask_offset
  };

  // Further reserved bits by opcode
  localparam logic [255:0] VecRsvdMaskSoftmax = {
    32'hFFFF_FFFF,  // word 7: eps
    32'h0000_0000,  // word 6
    32'h0000_FFFF,  // word 5: p_base
    160'h0
  };
  localparam logic [255:0] VecRsvdMaskNorm = {
    32'h0000_0000,  // word 7
    32'hFFFF_FFFF,  // word 6: scale
    160'h0,
    32'hFFFF_C800  // word 0: mask_offset and causal
  };
  // SOFTMAX without causal: mask_offset is reserved
  localparam logic [255:0] VecRsvdMaskNoCausal = {224'h0, 32'hFFFF_C000};

  // ==========================================================================
  // Status
  // ==========================================================================
  // Validation code beyond those of cmx_status_e
  localparam logic [7:0] ST_BAD_FIELD = 8'h16;

  // Status entry flag bit beyond those of cmx_pkg
  localparam int unsigned FlagEmptyRow = 4;

  // ==========================================================================
  // Registers
  // ==========================================================================
  localparam logic [31:0] VecIdValue = 32'h434D_5601;
  localparam logic [11:0] RegCntEmptyRows = 12'h05C;

  // ==========================================================================
  // Internal float
  // ==========================================================================
  // FP32 significand with a 10-bit exponent, no subnormals. Exponent 0 is a
  // signed zero, exponent 1023 an infinity (fraction 0) or a NaN.
  localparam int unsigned VfExpWidth = 10;
  localparam int unsigned VfManWidth = 23;
  localparam int unsigned VfBias = 511;

  typedef struct packed {
    logic                  sign;
    logic [VfExpWidth-1:0] exp;
    logic [VfManWidth-1:0] man;
  } cmx_vf_t;

  localparam int unsigned VfWidth = $bits(cmx_vf_t);

  localparam cmx_vf_t VfZero = '{sign: 1'b0, exp: '0, man: '0};
  localparam cmx_vf_t VfOne = '{sign: 1'b0, exp: VfExpWidth'(VfBias), man: '0};
  localparam cmx_vf_t VfInf = '{sign: 1'b0, exp: '1, man: '0};
  localparam cmx_vf_t VfNan = '{sign: 1'b0, exp: '1, man: 23'h40_0000};

  // Pipeline latencies of the arithmetic units in cycles. Every unit takes
  // its inputs into logic unregistered and ends in a register.
  localparam int unsigned FpAddLatency = 4;
  localparam int unsigned FpMulLatency = 3;
  localparam int unsigned FpExp2Latency = 10;
  localparam int unsigned FpRecipLatency = 10;
  localparam int unsigned FpRsqrtLatency = 14;
  localparam int unsigned FpDecodeLatency = 1;
  localparam int unsigned FpEncodeLatency = 2;
  localparam int unsigned FpCeilLatency = 1;
  localparam int unsigned FpToFixedLatency = 2;
  localparam int unsigned FpFromFixedLatency = 3;

  // ==========================================================================
  // Statistics accumulators
  // ==========================================================================
  localparam int unsigned SumFrac = 40;  // fraction bits below 2^k
  localparam int unsigned LaneSumWidth = 56;  // signed lane accumulator
  localparam int unsigned RowSumWidth = 60;  // signed sum over the lanes
  localparam int unsigned RiseMax = 63;  // shifts at or past this clear a sum
  localparam int unsigned RiseWidth = 6;

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================

  // Row job, cmx_vec_seq to an address generator
  typedef struct packed {
    logic [VecRowWidth-1:0]     row;
    logic [AddrWidth-1:0]       addr;      // first beat of the row
    logic [VecBeatCntWidth-1:0] beats;     // beats to read, 0 for none
    logic [VecCountWidth-1:0]   elems;     // elements before the causal limit
    logic                       skip;      // suppressed row, marker only
    logic                       last;      // last row of the command
  } cmx_vec_row_t;

  // Parameter load job, cmx_vec_seq to the port B address generator
  typedef struct packed {
    logic [AddrWidth-1:0]       addr;      // first gamma beat
    logic [VecBeatCntWidth-1:0] beats;     // gamma beats, then as many beta
    logic                       beta;      // LAYERNORM loads beta as well
  } cmx_vec_pload_t;

  // Read tag, one per read or per row without reads, in response order
  typedef struct packed {
    logic                       read;      // a response belongs to the tag
    logic                       param;     // parameter beat
    logic [VecRowWidth-1:0]     row;
    logic [VecBeatIdxWidth-1:0] beat;      // beat of the row, or parameter word
    logic [VecCountWidth-1:0]   elems;
    logic                       first;     // first beat of the row
    logic                       last;      // last beat of the row
    logic                       skip;
    logic                       cmd_last;
  } cmx_vec_tag_t;

  // Element class after screening
  typedef enum logic [1:0] {
    VCLS_NUM    = 2'd0,  // finite value
    VCLS_NAN    = 2'd1,  // NaN, t = +inf in SOFTMAX, infinity in a norm
    VCLS_WZERO  = 2'd2,  // t = -inf in SOFTMAX, weight zero
    VCLS_MASKED = 2'd3   // past the causal limit or the row end
  } cmx_vec_cls_e;

  // Slice control, one slice is 16 elements (8 for FP32 input)
  typedef struct packed {
    logic [VecRowWidth-1:0]      row;
    logic [VecSliceIdxWidth-1:0] slice;
    logic [VecCountWidth-1:0]    elems;
    logic                        first;     // first slice of the row
    logic                        last;      // last slice of the row
    logic                        err;       // from a beat read with an error
    logic                        skip;      // suppressed row, no data
    logic                        empty;     // row with no read, no data
    logic                        cmd_last;
  } cmx_vec_slice_ctl_t;

  // Slice, cmx_vec_unpack to cmx_vec_stats and cmx_vec_out
  typedef struct packed {
    cmx_vec_slice_ctl_t              ctl;
    cmx_vf_t                         x0;     // first element of the row
    logic [VecLanes-1:0][1:0]        cls;
    cmx_vf_t [VecLanes-1:0]          value;
  } cmx_vec_slice_t;

  // Row sums, cmx_vec_stats to cmx_vec_rowmath
  typedef struct packed {
    logic [VecRowWidth-1:0] row;
    logic                   err;      // statistics pass saw a read error
    logic                   nan_row;  // NaN class under the propagate policy
    logic                   empty;    // SOFTMAX row with no weight
    logic                   cmd_last;
    cmx_vf_t                k;        // SOFTMAX: K
    cmx_vf_t                s1;       // SOFTMAX: sum of 2^(t - K); LAYERNORM: sum of d
    cmx_vf_t                s2;       // LAYERNORM: sum of d^2; RMSNORM: sum of x^2
    cmx_vf_t                x0;
  } cmx_vec_sums_t;

  // Row statistics, cmx_vec_rowmath through the statistics FIFO to cmx_vec_out
  typedef struct packed {
    logic    err;
    logic    nan_row;
    logic    empty;
    cmx_vf_t a;  // SOFTMAX: K; LAYERNORM: mean
    cmx_vf_t b;  // SOFTMAX: 1/S; norms: r
  } cmx_vec_stats_t;

  // Output slice, cmx_vec_out through the output buffer to cmx_vec_writer
  typedef struct packed {
    cmx_vec_slice_ctl_t     ctl;
    logic                   nan_row;
    logic                   empty_row;  // SOFTMAX row without weight
    logic [VecLanes-1:0]    valid;  // element inside elems
    cmx_vf_t [VecLanes-1:0] value;
  } cmx_vec_oslice_t;

  // Row completion, cmx_vec_writer to cmx_vec_seq
  typedef struct packed {
    logic suppressed;  // skipped, or a beat dropped for a read error
    logic empty;       // written as zeros with no weight
    logic cmd_last;
  } cmx_vec_done_t;

  // ==========================================================================
  // Output path timing
  // ==========================================================================
  // Cycle at which each operand of an output lane is presented, counted from
  // the lane input register
  localparam int unsigned OutOffsetStage = FpMulLatency;
  localparam int unsigned OutExpStage = OutOffsetStage + FpAddLatency;
  localparam int unsigned OutFactorStage = OutExpStage + FpExp2Latency;
  localparam int unsigned OutGammaStage = OutFactorStage + FpMulLatency;
  localparam int unsigned OutBetaStage = OutGammaStage + FpMulLatency;
  localparam int unsigned OutLaneLatency = OutBetaStage + FpAddLatency + 1;

  // Parameter word read to its registered output
  localparam int unsigned VecParamReadLatency = 2;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [2:0] vec_fmt_bytes(input logic [1:0] fmt);
    unique case (fmt)
      VFMT_FP32: return 3'd4;
      VFMT_BF16: return 3'd2;
      default:   return 3'd1;
    endcase
  endfunction

  // Elements per slice: 8 for FP32 input, 16 otherwise
  function automatic logic [4:0] vec_slice_elems(input logic [1:0] in_fmt);
    return (in_fmt == VFMT_FP32) ? 5'd8 : 5'd16;
  endfunction

endpackage
