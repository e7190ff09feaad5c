// ============================================================================
// fv_vec_writer.sv : vector writer Y region and strobe proof harness
// ============================================================================
module fv_vec_writer
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter int unsigned MaxRows       = 3,
    parameter int unsigned MaxLen        = 40,
    parameter int unsigned RowCountWidth = $clog2(MaxRows + 1),
    parameter int unsigned LenWidth      = $clog2(MaxLen + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                halt,
    input logic                                start_req,
    input logic            [              1:0] new_in_fmt,
    input logic            [              1:0] new_out_fmt,
    input logic            [RowCountWidth-1:0] new_rows,
    input logic            [     LenWidth-1:0] new_len,
    input logic            [    AddrWidth-1:0] new_y_base,
    input logic            [    AddrWidth-1:0] new_y_stride,
    input logic                                offer_req,
    input logic            [              1:0] row_kind,
    input logic            [     LenWidth-1:0] row_beats_read,
    input logic                                slice_err,
    input cmx_vec_oslice_t                     slice_data,
    input logic                                wr_req_ready
);

  localparam int unsigned WideWidth = 20;
  localparam int unsigned SliceWidth = LenWidth + 1;

  typedef logic [WideWidth-1:0] wide_t;

  // Row kinds: read slices, a suppressed row, or a row without reads
  localparam logic [1:0] KindRead = 2'd0;
  localparam logic [1:0] KindSkip = 2'd1;
  localparam logic [1:0] KindEmpty = 2'd2;

  // ==========================================================================
  // Command
  // ==========================================================================
  // The command register and its start pulse change together, as in the
  // ring. A command starts only when the previous one has finished or was
  // flushed, and it always passes validation. Only the fields that the
  // writer reads are set, from inputs no wider than the small sizes need.
  cmx_vec_desc_t                     cmd;
  cmx_vec_desc_t                     new_cmd;
  logic                              cmd_start;
  logic                              cmd_open_q;
  logic          [RowCountWidth-1:0] rows_done_q;
  wide_t                             in_beats;
  wide_t                             out_beats;

  always_comb begin
    new_cmd          = '0;
    new_cmd.in_fmt   = new_in_fmt;
    new_cmd.out_fmt  = new_out_fmt;
    new_cmd.rows     = VecCountWidth'(new_rows);
    new_cmd.len      = VecCountWidth'(new_len);
    new_cmd.y_base   = new_y_base;
    new_cmd.y_stride = new_y_stride;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_start <= 1'b0;
      cmd       <= '0;
    end else begin
      cmd_start <= start_req;
      if (start_req) cmd <= new_cmd;
    end
  end

  // Element sizes are powers of two, so the harness shifts instead of
  // multiplying, and the row bases are sums of the stride.
  function automatic wide_t bytes_of(input wide_t len, input logic [1:0] fmt);
    unique case (fmt)
      VFMT_FP32: return len << 2;
      VFMT_BF16: return len << 1;
      default:   return len;
    endcase
  endfunction

  function automatic wide_t desc_row_base(input cmx_vec_desc_t desc, input int unsigned r);
    wide_t base = wide_t'(desc.y_base);
    for (int i = 0; i < r; i++) base += wide_t'(desc.y_stride);
    return base;
  endfunction

  function automatic logic command_ok(input cmx_vec_desc_t desc);
    wide_t beats;
    logic  fits;
    beats = (bytes_of(wide_t'(desc.len), desc.out_fmt) + 31) >> 5;
    fits  = 1'b1;
    for (int r = 0; r < MaxRows; r++) begin
      if (wide_t'(r) + 1 == wide_t'(desc.rows))
        fits = desc_row_base(desc, r) + beats <= wide_t'(1 << AddrWidth);
    end
    return desc.in_fmt != 2'd3 && desc.out_fmt != 2'd3 && desc.rows != '0 &&
        desc.rows <= MaxRows && desc.len != '0 && desc.len <= MaxLen &&
        (desc.rows == 1 || wide_t'(desc.y_stride) >= beats) && fits;
  endfunction

  assign in_beats  = (bytes_of(wide_t'(cmd.len), cmd.in_fmt) + 31) >> 5;
  assign out_beats = (bytes_of(wide_t'(cmd.len), cmd.out_fmt) + 31) >> 5;

  // ==========================================================================
  // Slice stream
  // ==========================================================================
  // The rows of a command arrive in order. A read row brings the slices of
  // its first beats read (fewer than all of them under a causal mask), a
  // suppressed or unread row one marker slice. The error bit and the data
  // are free on every slice, and a slice stays offered until it is taken.
  logic                                offer_q;
  cmx_vec_oslice_t                     offer_slice_q;
  logic                                oslice_ready;
  logic            [RowCountWidth-1:0] gen_row_q;
  logic            [   SliceWidth-1:0] gen_slice_q;
  logic            [   SliceWidth-1:0] gen_count_q;
  logic            [              1:0] gen_kind_q;
  logic                                gen_done_q;
  logic                                offer_next;
  logic                                row_first;
  logic            [              1:0] kind;
  logic            [   SliceWidth-1:0] count;
  cmx_vec_oslice_t                     next_slice;
  logic                                next_last;

  assign row_first = gen_slice_q == '0;
  assign kind = row_first ? row_kind : gen_kind_q;
  assign count      = !row_first ? gen_count_q :
      (cmd.in_fmt == VFMT_E4M3) ? SliceWidth'(row_beats_read) << 1 : SliceWidth'(row_beats_read);
  assign next_last = kind != KindRead || gen_slice_q == count - 1'b1;
  assign offer_next = cmd_open_q && !gen_done_q && offer_req && (!offer_q || oslice_ready);

  always_comb begin
    next_slice              = slice_data;
    next_slice.ctl.row      = VecRowWidth'(gen_row_q);
    next_slice.ctl.slice    = VecSliceIdxWidth'(gen_slice_q);
    next_slice.ctl.first    = row_first;
    next_slice.ctl.last     = next_last;
    next_slice.ctl.err      = kind == KindRead && slice_err;
    next_slice.ctl.skip     = kind == KindSkip;
    next_slice.ctl.empty    = kind == KindEmpty;
    next_slice.ctl.cmd_last = next_last && wide_t'(gen_row_q) == wide_t'(cmd.rows) - 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q     <= 1'b0;
      gen_row_q   <= '0;
      gen_slice_q <= '0;
      gen_count_q <= '0;
      gen_kind_q  <= KindRead;
      gen_done_q  <= 1'b0;
    end else if (flush || cmd_start) begin
      offer_q     <= 1'b0;
      gen_row_q   <= '0;
      gen_slice_q <= '0;
      gen_count_q <= '0;
      gen_kind_q  <= KindRead;
      gen_done_q  <= 1'b0;
    end else begin
      if (oslice_ready) offer_q <= 1'b0;
      if (offer_next) begin
        offer_q <= 1'b1;
        if (next_last) begin
          gen_row_q   <= gen_row_q + 1'b1;
          gen_slice_q <= '0;
          if (wide_t'(gen_row_q) == wide_t'(cmd.rows) - 1) gen_done_q <= 1'b1;
        end else begin
          gen_slice_q <= gen_slice_q + 1'b1;
        end
        if (row_first) begin
          gen_kind_q  <= row_kind;
          gen_count_q <= count;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer_next) offer_slice_q <= next_slice;
  end

  // ==========================================================================
  // Writer
  // ==========================================================================
  logic                 wr_req_valid;
  cmx_wr_req_t          wr_req;
  logic                 row_done_valid;
  cmx_vec_done_t        row_done;
  logic          [31:0] sat_count;
  logic                 nan_out;
  logic                 writer_idle;

  cmx_vec_writer #(
      .Cfg     (CmxVecCfgDefault),
      .wr_req_t(cmx_wr_req_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .halt          (halt),
      .cmd           (cmd),
      .cmd_start     (cmd_start),
      .oslice_valid  (offer_q),
      .oslice_ready  (oslice_ready),
      .oslice        (offer_slice_q),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (wr_req),
      .row_done_valid(row_done_valid),
      .row_done      (row_done),
      .sat_count     (sat_count),
      .nan_out       (nan_out),
      .idle          (writer_idle)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init_q = 1'b1;
  logic live_q;
  logic pipeline_empty;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open_q  <= 1'b0;
      rows_done_q <= '0;
    end else if (flush) begin
      cmd_open_q  <= 1'b0;
      rows_done_q <= '0;
    end else if (cmd_start) begin
      cmd_open_q  <= 1'b1;
      rows_done_q <= '0;
    end else if (row_done_valid) begin
      rows_done_q <= rows_done_q + 1'b1;
      if (wide_t'(rows_done_q) + 1 == wide_t'(cmd.rows)) cmd_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n) begin
      assume (!start_req || (!cmd_open_q && !cmd_start && !flush && command_ok(new_cmd)));
      assume (!(flush && cmd_start));
      if (row_first) begin
        assume (row_kind == KindRead || row_kind == KindSkip || row_kind == KindEmpty);
        assume (row_kind != KindRead ||
                (row_beats_read != '0 && wide_t'(row_beats_read) <= in_beats));
      end
    end
  end

  // ==========================================================================
  // Expected region
  // ==========================================================================
  // A write must be beat b of some row r of the command, below the row's
  // out_beats, with strobes on exactly the row's bytes of that beat. The
  // candidates are listed, so the check needs no subtraction.
  localparam int unsigned MaxBeats = (MaxLen * 4 + 31) / 32;

  wide_t row_bytes;

  assign row_bytes = bytes_of(wide_t'(cmd.len), cmd.out_fmt);

  function automatic logic [AddrWidth-1:0] base_of(input int unsigned r);
    logic [AddrWidth-1:0] base = cmd.y_base;
    for (int i = 0; i < MaxRows; i++) begin
      if (i < r) base = base + cmd.y_stride;
    end
    return base;
  endfunction

  function automatic logic in_region(input cmx_wr_req_t req);
    logic hit = 1'b0;
    for (int r = 0; r < MaxRows; r++) begin
      for (int b = 0; b < MaxBeats; b++) begin
        wide_t                 bytes_left = row_bytes - wide_t'(32 * b);
        logic  [AddrWidth-1:0] addr = base_of(r) + AddrWidth'(b);
        logic  [StrbWidth-1:0] strb;
        strb = (bytes_left >= 32) ? '1 : StrbWidth'((33'd1 << bytes_left[5:0]) - 1);
        if (wide_t'(r) < wide_t'(cmd.rows) && wide_t'(b) < out_beats && req.addr == addr &&
            req.strb == strb) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  // ==========================================================================
  // Properties
  // ==========================================================================
  assert property (@(posedge clk) !rst_n || !wr_req_valid || in_region(wr_req));

  // A command that has finished or was flushed leaves nothing in the writer
  assert property (@(posedge clk) !rst_n || cmd_open_q || cmd_start || pipeline_empty);

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The slices in flight form one sequence: the writer's position (row
  // row_index_q, or the next row while it writes zero beats), the pack FIFO
  // from its head, the two encoder stages, the offered slice and the next
  // slice of the stream. Each follows the one before it in row and slice
  // order. The row address is the base of the writer's row, the write queue
  // holds only writes inside the region, and the registered command fields
  // match the command outside its start cycle.
  localparam int unsigned Items = 7;

  typedef struct packed {
    logic                        valid;
    logic [VecRowWidth-1:0]      row;
    logic [VecSliceIdxWidth-1:0] slice;
    logic                        last;
    logic                        marker;
  } item_t;

  item_t [    Items-1:0] items;
  logic  [AddrWidth-1:0] writer_base;
  logic  [VecRowWidth:0] position;
  logic                  active;
  logic  [          1:0] queued_row_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else if (flush) live_q <= 1'b0;
    else if (cmd_start) live_q <= 1'b1;
  end

  function automatic item_t item_of(input logic valid, input logic [VecRowWidth-1:0] row,
                                    input logic [VecSliceIdxWidth-1:0] slice, input logic last,
                                    input logic marker);
    item_t item;
    item.valid  = valid;
    item.row    = row;
    item.slice  = slice;
    item.last   = last;
    item.marker = marker;
    return item;
  endfunction

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      automatic int unsigned slot = (int'(u_dut.u_pack_fifo.rd_ptr) + i) % 4;
      items[i] = item_of(
        i < int'(u_dut.u_pack_fifo.fill),
        u_dut.u_pack_fifo.mem[slot].info.row,
        u_dut.u_pack_fifo.mem[slot].info.slice,
        u_dut.u_pack_fifo.mem[slot].info.last,
        u_dut.u_pack_fifo.mem[slot].info.skip || u_dut.u_pack_fifo.mem[slot].info.empty
      );
    end
    items[4] = item_of(
      u_dut.encode_valid_q[1],
      u_dut.encode_info_q[1].row,
      u_dut.encode_info_q[1].slice,
      u_dut.encode_info_q[1].last,
      u_dut.encode_info_q[1].skip || u_dut.encode_info_q[1].empty
    );
    items[5] = item_of(
      u_dut.encode_valid_q[0],
      u_dut.encode_info_q[0].row,
      u_dut.encode_info_q[0].slice,
      u_dut.encode_info_q[0].last,
      u_dut.encode_info_q[0].skip || u_dut.encode_info_q[0].empty
    );
    items[6] = item_of(
      offer_q,
      offer_slice_q.ctl.row,
      offer_slice_q.ctl.slice,
      offer_slice_q.ctl.last,
      offer_slice_q.ctl.skip || offer_slice_q.ctl.empty
    );
  end

  assign active = live_q && !cmd_start;

  always_comb begin
    queued_row_ends = '0;
    for (int i = 0; i < 2; i++) begin
      automatic logic slot = 1'(u_dut.u_queue.rd_ptr + i);
      if (i < int'(u_dut.u_queue.fill) && u_dut.u_queue.mem[slot].row_end) queued_row_ends += 1'b1;
    end
  end

  assign writer_base = base_of(int'(u_dut.row_index_q));
  assign pipeline_empty = u_dut.pending_q == '0 && !u_dut.fill_q && !u_dut.half_q &&
      u_dut.u_queue.fill == '0 && !offer_q;

  always_comb begin
    if (rst_n) begin
      // Writer FIFOs and counts
      assert (u_dut.pending_q == 3'(u_dut.u_pack_fifo.fill) + 3'(u_dut.encode_valid_q[0]) +
              3'(u_dut.encode_valid_q[1]));
      assert (u_dut.u_pack_fifo.fill <= 4 && u_dut.pending_q <= 4);
      assert (u_dut.u_pack_fifo.wr_ptr == 2'(u_dut.u_pack_fifo.rd_ptr + u_dut.u_pack_fifo.fill));
      assert (u_dut.u_queue.fill <= 2);
      assert (u_dut.u_queue.wr_ptr == 1'(u_dut.u_queue.rd_ptr + u_dut.u_queue.fill));
      for (int i = 0; i < 2; i++) begin
        if (i < int'(u_dut.u_queue.fill)) begin
          assert (!u_dut.u_queue.mem[1'(u_dut.u_queue.rd_ptr+i)].write ||
                  in_region(u_dut.u_queue.mem[1'(u_dut.u_queue.rd_ptr+i)].req));
        end
      end

      // Command fields
      assert (!cmd_start || pipeline_empty);
      if (active) begin
        assert (u_dut.layout_q == u_dut.layout_d);
        assert (u_dut.y_stride_q == cmd.y_stride);
        assert (wide_t'(u_dut.final_beat_q) + 1 == out_beats);
        assert (u_dut.tail_strb_q == ((row_bytes[4:0] == '0) ? '1 :
                StrbWidth'((33'd1 << row_bytes[4:0]) - 1'b1)));
      end

      // Stream and rows
      assert (!live_q || command_ok(cmd));
      assert (!active || !gen_done_q ||
              (wide_t'(gen_row_q) == wide_t'(cmd.rows) && gen_slice_q == '0));
      assert (!active || wide_t'(gen_row_q) <= wide_t'(cmd.rows));
      assert (!active || gen_done_q || wide_t'(gen_row_q) < wide_t'(cmd.rows));
      assert (gen_slice_q == '0 || gen_kind_q == KindRead);
      assert (!active || gen_slice_q == '0 ||
              (gen_slice_q < gen_count_q && wide_t'(gen_count_q) <= 2 * in_beats));
      assert (!u_dut.half_q || (u_dut.layout_q == 2'd0 && u_dut.u_pack_fifo.fill != '0 &&
                                !items[0].marker));
      if (!live_q) begin
        assert (pipeline_empty && !cmd_open_q);
      end else if (active) begin
        assert (u_dut.row_addr_q == writer_base);
        assert (wide_t'(u_dut.row_index_q) <= wide_t'(cmd.rows));
        assert (!u_dut.fill_q || wide_t'(u_dut.row_index_q) < wide_t'(cmd.rows));
        assert (!u_dut.fill_q || u_dut.fill_beat_q <= u_dut.final_beat_q);
        assert (cmd_open_q == (wide_t'(rows_done_q) != wide_t'(cmd.rows)));
        assert (wide_t'(u_dut.row_index_q) == wide_t'(rows_done_q) + wide_t'(queued_row_ends));
        assert (wide_t'(u_dut.row_index_q) != wide_t'(cmd.rows) || u_dut.u_queue.fill == '0 ||
                u_dut.u_queue.mem[1'(u_dut.u_queue.wr_ptr-1'b1)].row_end);
      end
    end
  end

  // Row and slice order along the sequence
  always_comb begin
    position = (VecRowWidth + 1)'(u_dut.row_index_q) + (VecRowWidth + 1)'(u_dut.fill_q);
    if (rst_n && active) begin
      automatic logic                        seen = 1'b0;
      automatic logic [     VecRowWidth-1:0] prev_row = '0;
      automatic logic [VecSliceIdxWidth-1:0] prev_slice = '0;
      automatic logic                        prev_last = 1'b0;
      for (int i = 0; i < Items; i++) begin
        if (items[i].valid) begin
          assert (!items[i].marker || (items[i].last && items[i].slice == '0));
          assert (wide_t'(items[i].row) < wide_t'(cmd.rows));
          if (!seen) begin
            assert ((VecRowWidth + 1)'(items[i].row) == position);
          end else begin
            assert (items[i].row == prev_row + VecRowWidth'(prev_last));
            assert (items[i].slice == (prev_last ? '0 : prev_slice + 1'b1));
          end
          seen       = 1'b1;
          prev_row   = items[i].row;
          prev_slice = items[i].slice;
          prev_last  = items[i].last;
        end
      end
      if (!seen) begin
        assert ((VecRowWidth + 1)'(gen_row_q) == position);
      end else begin
        assert (VecRowWidth'(gen_row_q) == prev_row + VecRowWidth'(prev_last));
        assert (VecSliceIdxWidth'(gen_slice_q) == (prev_last ? '0 : prev_slice + 1'b1));
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================
  // A write in each case that the proof covers, reached from reset by
  // vec_writer_reach.sby
  logic [1:0] starts_q;
  logic       after_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_q      <= '0;
      after_flush_q <= 1'b0;
    end else begin
      if (cmd_start && starts_q != 2'd3) starts_q <= starts_q + 1'b1;
      if (flush && cmd_open_q) after_flush_q <= 1'b1;
    end
  end

  // Third row, with a partial tail strobe
  cover property (@(posedge clk) rst_n && wr_req_valid && wr_req_ready && rows_done_q == 2 &&
                  wr_req.strb != '1);

  // Second command, and a command after an abort flush
  cover property (@(posedge clk) rst_n && wr_req_valid && wr_req_ready && starts_q == 2);
  cover property (@(posedge clk) rst_n && wr_req_valid && wr_req_ready && after_flush_q &&
                  cmd_open_q);

  // Row with a dropped beat ending on a write, and a held final beat
  cover property (@(posedge clk) rst_n && row_done_valid && row_done.suppressed &&
                  u_dut.queue_head.write);
  cover property (@(posedge clk) rst_n && u_dut.step_take && u_dut.tail);

endmodule
