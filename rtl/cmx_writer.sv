// ============================================================================
// cmx_writer.sv : result row packing and write port
// ============================================================================
module cmx_writer
  import cmx_pkg::*;
#(
    parameter cmx_cfg_t Cfg      = CmxCfgDefault,
    parameter type      wr_req_t = cmx_wr_req_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                              halt,
    input  logic                              cmd_start,
    // The descriptor is broadcast whole and only its C fields are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_desc_t                         cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              in_valid,
    output logic                              in_ready,
    input  logic      [    Cfg.dim-1:0][31:0] in_data,
    input  logic      [DimIdxWidth-1:0]       in_row,
    input  logic                              in_last,
    // Parameter set and column flags belong to the post-processing.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_tile_t                         in_tile,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              in_poison,
    output logic                              wr_req_valid,
    input  logic                              wr_req_ready,
    output wr_req_t                           wr_req,
    output logic                              tile_done,
    output logic                              tile_done_last,
    output logic      [           15:0]       suppressed_count,
    output logic                              idle
);

  localparam int unsigned Dim = Cfg.dim;
  localparam int unsigned DimLog = $clog2(Dim);
  localparam int unsigned MaxBeats = (Dim * 4) / BeatBytes;
  localparam int unsigned BeatIdxWidth = (MaxBeats > 1) ? $clog2(MaxBeats) : 1;
  localparam int unsigned RowIdxWidth = DimFieldWidth;
  localparam int unsigned ColBeatWidth = DimFieldWidth + 2 - $clog2(BeatBytes);
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned OutFormats = 3;
  localparam int unsigned ByteLanes = BeatBytes;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned GroupBytes = 8;
  localparam int unsigned ByteGroups = ByteLanes / GroupBytes;

  typedef struct packed {
    logic    write;
    logic    tile_end;
    logic    last_cmd;
    wr_req_t req;
  } out_entry_t;

  // ==========================================================================
  // Command fields
  // ==========================================================================
  // Log2 of the output element size. The register here sizes the row, and
  // the packing network reads the kept copies next to the row register.
  logic [            1:0] out_shift_d;
  logic [            1:0] out_shift_q;
  logic [  AddrWidth-1:0] c_base_q;
  logic [StrideWidth-1:0] c_stride_q;

  always_comb begin
    unique case (cmd.out_fmt)
      OUT_BF16: out_shift_d = 2'd1;
      OUT_FP32: out_shift_d = 2'd2;
      default:  out_shift_d = 2'd0;
    endcase
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_shift_q <= '0;
      c_base_q    <= '0;
      c_stride_q  <= '0;
    end else begin
      out_shift_q <= out_shift_d;
      c_base_q    <= cmd.c_base;
      c_stride_q  <= cmd.c_stride;
    end
  end

  // ==========================================================================
  // Input row capture
  // ==========================================================================
  logic                          take_row;
  logic                          skip_row;
  logic                          tile_poison_q;
  logic [ColBeatWidth-1:0]       col_beat;
  logic [             7:0]       valid_bytes;

  logic                          s1_valid;
  logic                          s1_skip;
  logic                          s1_last;
  logic                          s1_last_cmd;
  logic [         Dim-1:0][31:0] s1_data;
  logic [         Dim-1:0]       s1_col_mask;
  // No row is shorter than a beat at DIM 32, so the slot then has no reader.
  // verilator lint_off UNUSEDSIGNAL
  logic [   SlotWidth-1:0]       s1_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic [ RowIdxWidth-1:0]       s1_row_index;
  logic [   AddrWidth-1:0]       s1_base;
  logic [BeatIdxWidth-1:0]       s1_final_beat;
  logic                          s1_drop;
  logic                          s1_advance;

  logic                          r_valid;
  logic                          r_finish;
  logic                          r_load;

  assign take_row = in_valid && in_ready;
  assign skip_row = in_poison || tile_poison_q || (DimCntWidth'(in_row) >= in_tile.rows);
  assign col_beat = ColBeatWidth'(((DimFieldWidth + 2)'(in_tile.n0) << out_shift_q) >> BeatShift);
  assign valid_bytes = 8'(in_tile.cols) << out_shift_q;

  // A row that is skipped and does not end its tile leaves stage 1 at once.
  assign s1_drop = s1_skip && !s1_last;
  assign s1_advance = s1_valid && (s1_drop || !r_valid || r_finish);
  assign r_load = s1_advance && !s1_drop;
  assign in_ready = !s1_valid || s1_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (flush) begin
      s1_valid <= 1'b0;
    end else if (in_ready) begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_row) begin
      s1_skip       <= skip_row;
      s1_last       <= in_last;
      s1_last_cmd   <= in_tile.last_cmd;
      s1_data       <= in_data;
      s1_slot       <= in_tile.n0[DimLog+:SlotWidth];
      s1_row_index  <= in_tile.m0 + RowIdxWidth'(in_row);
      s1_base       <= c_base_q + AddrWidth'(col_beat);
      s1_final_beat <= BeatIdxWidth'((valid_bytes - 1'b1) >> BeatShift);
      for (int j = 0; j < Dim; j++) begin
        s1_col_mask[j] <= (DimCntWidth'(j) < in_tile.cols);
      end
    end
  end

  // ==========================================================================
  // Suppressed tiles
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_poison_q    <= 1'b0;
      suppressed_count <= '0;
    end else if (flush || cmd_start) begin
      tile_poison_q    <= 1'b0;
      suppressed_count <= '0;
    end else if (take_row) begin
      tile_poison_q <= !in_last && (tile_poison_q || in_poison);
      if (in_last && (tile_poison_q || in_poison) && (suppressed_count != '1)) begin
        suppressed_count <= suppressed_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Row packing
  // ==========================================================================
  // A row shorter than a beat is repeated across the beat, so only its
  // strobes need to move to the tile's byte offset.
  logic [OutFormats-1:0][MaxBeats-1:0][ BeatBits-1:0] pack_data;
  logic [OutFormats-1:0][MaxBeats-1:0][ByteLanes-1:0] pack_strb;

  for (genvar f = 0; f < OutFormats; f++) begin : gen_format
    localparam int unsigned RowBytes = Dim << f;
    localparam int unsigned Slots = (RowBytes >= BeatBytes) ? 1 : BeatBytes / RowBytes;

    for (genvar b = 0; b < MaxBeats; b++) begin : gen_beat
      for (genvar y = 0; y < ByteLanes; y++) begin : gen_byte
        localparam int unsigned RowByte = (BeatBytes * b + y) % RowBytes;
        localparam int unsigned Column = RowByte >> f;
        localparam int unsigned ElemByte = RowByte % (1 << f);
        localparam int unsigned Slot = y / RowBytes;

        assign pack_data[f][b][8*y+:8] = s1_data[Column][8*ElemByte+:8];

        if (Slots > 1) begin : gen_slot
          assign pack_strb[f][b][y] = s1_col_mask[Column] &&
              (SlotWidth'(Slot) == (s1_slot & SlotWidth'(Slots - 1)));
        end else begin : gen_full
          assign pack_strb[f][b][y] = s1_col_mask[Column];
        end
      end
    end
  end

  // ==========================================================================
  // Row register
  // ==========================================================================
  logic                          r_write;
  logic                          r_tile_end;
  logic                          r_last_cmd;
  logic       [   AddrWidth-1:0] r_prod;
  logic       [   AddrWidth-1:0] r_base;
  logic       [BeatIdxWidth-1:0] r_final_beat;
  logic       [BeatIdxWidth-1:0] r_beat;
  logic                          r_on_final;
  logic                          push_ok;
  logic                          out_push_ready;
  logic       [    BeatBits-1:0] beat_data;
  logic       [   ByteLanes-1:0] beat_strb;
  out_entry_t                    out_push;

  assign r_on_final = (r_beat == r_final_beat);
  assign push_ok    = r_valid && out_push_ready && !halt;
  assign r_finish   = push_ok && (!r_write || r_on_final);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_beat  <= '0;
    end else if (flush) begin
      r_valid <= 1'b0;
      r_beat  <= '0;
    end else begin
      if (r_load) r_valid <= 1'b1;
      else if (r_finish) r_valid <= 1'b0;

      if (r_load || r_finish) r_beat <= '0;
      else if (push_ok) r_beat <= r_beat + 1'b1;
    end
  end

  // Register the row times stride product here to keep the multiply out of
  // the request path. Only its low 16 bits are kept, as on the port.
  always_ff @(posedge clk) begin
    if (r_load) begin
      r_write      <= !s1_skip;
      r_tile_end   <= s1_last;
      r_last_cmd   <= s1_last_cmd;
      r_prod       <= AddrWidth'(AddrWidth'(s1_row_index) * AddrWidth'(c_stride_q));
      r_base       <= s1_base;
      r_final_beat <= s1_final_beat;
    end
  end

  // Each group of eight byte lanes has its own copy of the format select and
  // of the beat index, so neither select is read across a whole beat. The
  // keep attribute stops synthesis from merging the copies.
  logic [ByteGroups-1:0][             1:0] group_shift;
  logic [ByteGroups-1:0][BeatIdxWidth-1:0] group_beat;

  for (genvar g = 0; g < ByteGroups; g++) begin : g_group
    localparam int unsigned Bits = 8 * GroupBytes;

    logic [             1:0]                 shift_q;
    logic [BeatIdxWidth-1:0]                 beat_q;
    logic [    MaxBeats-1:0][      Bits-1:0] data_q;
    logic [    MaxBeats-1:0][GroupBytes-1:0] strb_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shift_q <= '0;
      end else begin
        shift_q <= out_shift_d;
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (flush || r_load || r_finish) begin
        beat_q <= '0;
      end else if (push_ok) begin
        beat_q <= beat_q + 1'b1;
      end
    end

    assign group_shift[g] = shift_q;
    assign group_beat[g]  = beat_q;

    always_ff @(posedge clk) begin
      if (r_load) begin
        for (int b = 0; b < MaxBeats; b++) begin
          data_q[b] <= pack_data[shift_q][b][g*Bits+:Bits];
          strb_q[b] <= pack_strb[shift_q][b][g*GroupBytes+:GroupBytes];
        end
      end
    end

    assign beat_data[g*Bits+:Bits]             = data_q[beat_q];
    assign beat_strb[g*GroupBytes+:GroupBytes] = strb_q[beat_q];
  end

  always_comb begin
    out_push          = '0;
    out_push.write    = r_write;
    out_push.tile_end = r_tile_end && (!r_write || r_on_final);
    out_push.last_cmd = r_last_cmd;
    out_push.req.addr = r_base + r_prod + AddrWidth'(r_beat);
    out_push.req.strb = beat_strb;
    out_push.req.data = beat_data;
  end

  // ==========================================================================
  // Write queue and port
  // ==========================================================================
  // Two entries keep the row register moving while the port holds the head,
  // so no path runs from the port ready back to the input.
  logic             out_valid;
  logic             out_pop;
  logic             out_empty;
  logic             out_full;
  logic       [1:0] out_count;
  out_entry_t       out_head;
  logic             held_q;

  cmx_fifo #(
      .data_t(out_entry_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_ok),
      .push_ready(out_push_ready),
      .push_data (out_push),
      .pop_valid (out_valid),
      .pop_ready (out_pop),
      .pop_data  (out_head),
      .empty     (out_empty),
      .full      (out_full),
      .count     (out_count)
  );

  // A write that was presented before halt rose stays presented.
  assign wr_req_valid = out_valid && out_head.write && (!halt || held_q);
  assign wr_req       = out_head.req;
  assign out_pop      = (wr_req_valid && wr_req_ready) || (out_valid && !out_head.write && !halt);
  assign idle         = !wr_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= 1'b0;
      tile_done      <= 1'b0;
      tile_done_last <= 1'b0;
    end else if (flush) begin
      held_q         <= 1'b0;
      tile_done      <= 1'b0;
      tile_done_last <= 1'b0;
    end else begin
      held_q         <= wr_req_valid && !wr_req_ready;
      tile_done      <= out_pop && out_head.tile_end;
      tile_done_last <= out_pop && out_head.tile_end && out_head.last_cmd;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [39:0] c_region_end;

  always_comb begin
    c_region_end = 40'(cmd.c_base) + (40'(cmd.m) - 40'd1) * 40'(cmd.c_stride) +
        ((40'(cmd.n) * 40'(cmx_out_bytes(cmd.out_fmt)) + 40'd31) >> 5);
  end

  initial
    assert (Dim == 8 || Dim == 16 || Dim == 32)
    else $fatal(1, "cmx_writer: DIM must be 8, 16 or 32");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ))
  else $error("cmx_writer: write changed before acceptance");

  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> (wr_req.strb != '0))
  else $error("cmx_writer: write with an empty strobe");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> (40'(wr_req.addr) >= 40'(cmd.c_base)) && (40'(wr_req.addr) < c_region_end))
  else $error("cmx_writer: write outside the C region");

  assert property (@(posedge clk) disable iff (!rst_n) halt && wr_req_valid |-> $past(
      wr_req_valid
  ) && !$past(
      wr_req_ready
  ))
  else $error("cmx_writer: new write presented during halt");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_start |-> !s1_valid && !r_valid && out_empty && !tile_poison_q && !held_q && !tile_done)
  else $error("cmx_writer: state left over at command start");

  assert property (@(posedge clk) disable iff (!rst_n) push_ok |-> out_push_ready)
  else $error("cmx_writer: push into a full write queue");

  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> out_valid)
  else $error("cmx_writer: pop from an empty write queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(flush || cmd_start) |=> suppressed_count >= $past(
      suppressed_count
  ))
  else $error("cmx_writer: suppressed tile count wrapped");

  // Reset checks start after the first edge, when a flop whose reset input
  // powered up low has taken its reset. The marker needs its initial value.
  // verilator lint_off PROCASSINIT
  logic clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;
  // verilator lint_on PROCASSINIT

  assert property (@(posedge clk) clocked_q && !rst_n |-> !wr_req_valid && !tile_done)
  else $error("cmx_writer: write or tile completion during reset");

  assert property (@(posedge clk) disable iff (!rst_n) out_full |-> (out_count == 2'(OutDepth)))
  else $error("cmx_writer: write queue count inconsistent");

  assert property (@(posedge clk) disable iff (!rst_n) r_valid && r_write |-> r_beat <= r_final_beat)
  else $error("cmx_writer: beat index past the row");

  assert property (@(posedge clk) disable iff (!rst_n)
      group_shift == {ByteGroups{out_shift_q}} && group_beat == {ByteGroups{r_beat}})
  else $error("cmx_writer: select copies disagree");
`endif

endmodule
