// ============================================================================
// tb_cmx_ram_fifo.sv : RAM-backed FIFO against a reference queue
// ============================================================================
module tb_cmx_ram_fifo;

  localparam int unsigned Cases = 4;
  localparam int unsigned PhaseCycles = 700;
  localparam int unsigned Rounds = 6;
  localparam int unsigned Phases = 5;
  localparam int unsigned ResetRound = 3;

  // Phase stimulus: push and pop percentages
  localparam int unsigned PushPercent[Phases] = '{90, 10, 100, 50, 70};
  localparam int unsigned PopPercent[Phases] = '{10, 90, 100, 50, 30};

  logic        clk;
  logic        rst_n;
  int unsigned phase;
  bit          done;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Cases
  // ==========================================================================
  // Widths and depths pick every register-file shape and the flop fallback:
  // 32 x 257 (32x46 macros), 32 x 65 (flops), 64 x 72 (64x64 macros) and
  // 128 x 40 (one 128x64 macro).
  for (genvar i = 0; i < Cases; i++) begin : g_case
    localparam int unsigned Width = (i == 0) ? 257 : (i == 1) ? 65 : (i == 2) ? 72 : 40;
    localparam int unsigned Depth = (i == 0) ? 32 : (i == 1) ? 32 : (i == 2) ? 64 : 128;

    typedef logic [Width-1:0] word_t;

    logic                              flush;
    logic                              push_valid;
    logic                              push_ready;
    word_t                             push_data;
    logic                              pop_valid;
    logic                              pop_ready;
    word_t                             pop_data;
    logic                              empty;
    logic                              full;
    logic        [$clog2(Depth+1)-1:0] count;

    word_t                             expected         [$];
    int unsigned                       errors;
    int unsigned                       pops;
    int unsigned                       full_rate_cycles;
    int unsigned                       full_rate_pops;
    int unsigned                       full_seen;
    bit                                push_waiting;

    cmx_ram_fifo #(
        .data_t(word_t),
        .Depth (Depth)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .empty     (empty),
        .full      (full),
        .count     (count)
    );

    function automatic word_t random_word();
      word_t word;
      for (int b = 0; b < Width; b += 32) word = (word << 32) | word_t'($urandom);
      return word;
    endfunction

    task automatic report(string what);
      errors++;
      if (errors <= 10)
        $display("FAIL case %0d (%0d x %0d) phase %0d: %s", i, Depth, Width, phase, what);
    endtask

    initial begin
      errors           = 0;
      pops             = 0;
      full_rate_cycles = 0;
      full_rate_pops   = 0;
      full_seen        = 0;
      push_waiting     = 1'b0;
      flush            = 1'b0;
      push_valid       = 1'b0;
      push_data        = '0;
      pop_ready        = 1'b0;
    end

    // Inputs change and outputs are checked on the falling edge. The reference
    // queue takes the transfers of the next rising edge.
    always @(negedge clk) begin
      if (!done && rst_n) begin
        bit held;
        bit push_now;
        bit pop_now;

        // State against the reference
        if (int'(count) != expected.size())
          report($sformatf("count %0d, want %0d", count, expected.size()));
        if (empty != (expected.size() == 0)) report("empty flag");
        if (full != (expected.size() == Depth)) report("full flag");
        if (push_ready != (expected.size() < Depth)) report("push_ready");
        if (pop_valid != (expected.size() != 0)) report("pop_valid does not match the queue");
        if (pop_valid && expected.size() != 0 && pop_data != expected[0]) report("head data");
        if (full) full_seen++;

        // Stimulus
        held  = push_waiting;
        flush = (phase == 3) && ($urandom_range(199) == 0);
        if (!held) begin
          push_valid = ($urandom_range(99) < PushPercent[phase]);
          push_data  = random_word();
        end
        pop_ready = ($urandom_range(99) < PopPercent[phase]);

        // Transfers at the next edge
        push_now = push_valid && push_ready;
        pop_now = pop_valid && pop_ready;
        push_waiting = push_valid && !push_ready && !flush;
        if (phase == 2 && expected.size() != 0) begin
          full_rate_cycles++;
          if (pop_now) full_rate_pops++;
        end
        if (flush) begin
          expected.delete();
        end else begin
          if (pop_now) begin
            void'(expected.pop_front());
            pops++;
          end
          if (push_now) expected.push_back(push_data);
        end
      end else if (!rst_n) begin
        expected.delete();
        flush        = 1'b0;
        push_valid   = 1'b0;
        pop_ready    = 1'b0;
        push_waiting = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned errors;
    errors = 0;
    done   = 1'b0;
    phase  = 0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int round = 0; round < Rounds; round++) begin
      for (int p = 0; p < Phases; p++) begin
        phase = p;
        repeat (PhaseCycles) @(posedge clk);
      end

      // Reset in mid-traffic, then traffic from the first cycle after it
      if (round == ResetRound) begin
        phase = 3;
        repeat (17) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    done = 1'b1;
    @(posedge clk);

    // Summary
    errors = g_case[0].errors + g_case[1].errors + g_case[2].errors + g_case[3].errors;
    $display("case 0: %0d pops, full %0d cycles, %0d of %0d full-rate cycles popped",
             g_case[0].pops, g_case[0].full_seen, g_case[0].full_rate_pops,
             g_case[0].full_rate_cycles);
    $display("case 1: %0d pops, full %0d cycles, %0d of %0d full-rate cycles popped",
             g_case[1].pops, g_case[1].full_seen, g_case[1].full_rate_pops,
             g_case[1].full_rate_cycles);
    $display("case 2: %0d pops, full %0d cycles, %0d of %0d full-rate cycles popped",
             g_case[2].pops, g_case[2].full_seen, g_case[2].full_rate_pops,
             g_case[2].full_rate_cycles);
    $display("case 3: %0d pops, full %0d cycles, %0d of %0d full-rate cycles popped",
             g_case[3].pops, g_case[3].full_seen, g_case[3].full_rate_pops,
             g_case[3].full_rate_cycles);
    if (g_case[0].full_rate_pops != g_case[0].full_rate_cycles ||
        g_case[1].full_rate_pops != g_case[1].full_rate_cycles ||
        g_case[2].full_rate_pops != g_case[2].full_rate_cycles ||
        g_case[3].full_rate_pops != g_case[3].full_rate_cycles) begin
      errors++;
      $display("FAIL a pop was missed while the FIFO held entries and pop_ready was high");
    end
    if (g_case[0].full_seen == 0 || g_case[1].full_seen == 0 || g_case[2].full_seen == 0 ||
        g_case[3].full_seen == 0) begin
      errors++;
      $display("FAIL a FIFO was never filled");
    end
    if (errors == 0) $display("PASS tb_cmx_ram_fifo");
    else $display("FAIL tb_cmx_ram_fifo: %0d errors", errors);
    $finish;
  end

endmodule
