// ============================================================================
// cmx_vec_params.sv : gamma and beta buffer on one-port RAMs
// ============================================================================
module cmx_vec_params
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
#(
    parameter cmx_vec_cfg_t Cfg = CmxVecCfgDefault
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    flush,
    // Only the opcode and the length are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmx_vec_desc_t                                           cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                    cmd_start,
    input  logic                                                    param_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [                    VecBeatIdxWidth-1:0] param_word,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [                           BeatBits-1:0] param_data,
    input  logic                                                    param_err,
    output logic                                                    load_done,
    output logic                                                    load_err,
    input  logic                                                    gamma_rd_en,
    input  logic          [$clog2(Cfg.param_channels/VecLanes)-1:0] gamma_rd_word,
    output logic          [                           BeatBits-1:0] gamma_rd_data,
    input  logic                                                    beta_rd_en,
    input  logic          [$clog2(Cfg.param_channels/VecLanes)-1:0] beta_rd_word,
    output logic          [                           BeatBits-1:0] beta_rd_data
);

  localparam int unsigned Words = Cfg.param_channels / VecLanes;
  localparam int unsigned WordWidth = $clog2(Words);

  typedef logic [BeatBits-1:0] word_t;

  // ==========================================================================
  // Command fields
  // ==========================================================================
  logic [VecBeatCntWidth-1:0] final_word_q;
  logic                       load_beta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_word_q <= '0;
      load_beta_q  <= 1'b0;
    end else begin
      final_word_q <= VecBeatCntWidth'((cmd.len + VecCountWidth'(VecLanes - 1)) >> 4) - 1'b1;
      load_beta_q  <= (cmd.opcode == VOP_LAYERNORM);
    end
  end

  // ==========================================================================
  // Load
  // ==========================================================================
  // Parameter beats arrive in read order, gamma first, so a local count
  // places them and the word field of the tag is only checked.
  logic [VecBeatCntWidth-1:0] word_q;
  logic                       beta_phase_q;
  logic                       load_final;
  logic                       gamma_write;
  logic                       beta_write;

  assign load_final  = param_valid && (word_q == final_word_q) && (beta_phase_q || !load_beta_q);
  assign gamma_write = param_valid && !beta_phase_q;
  assign beta_write  = param_valid && beta_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q       <= '0;
      beta_phase_q <= 1'b0;
      load_done    <= 1'b0;
      load_err     <= 1'b0;
    end else if (flush || cmd_start) begin
      word_q       <= '0;
      beta_phase_q <= 1'b0;
      load_done    <= 1'b0;
      load_err     <= 1'b0;
    end else begin
      load_done <= load_final;
      if (param_valid && param_err) load_err <= 1'b1;

      if (param_valid) begin
        if (word_q == final_word_q) begin
          word_q       <= '0;
          beta_phase_q <= load_beta_q && !beta_phase_q;
        end else begin
          word_q <= word_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Gamma and beta RAMs
  // ==========================================================================
  word_t gamma_ram_data;
  word_t beta_ram_data;

  cmx_ram_1p #(
      .data_t(word_t),
      .Words (Words)
  ) u_gamma_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (gamma_write || gamma_rd_en),
      .we     (gamma_write),
      .addr   (gamma_write ? WordWidth'(word_q) : gamma_rd_word),
      .wr_data(param_data),
      .rd_data(gamma_ram_data)
  );

  cmx_ram_1p #(
      .data_t(word_t),
      .Words (Words)
  ) u_beta_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (beta_write || beta_rd_en),
      .we     (beta_write),
      .addr   (beta_write ? WordWidth'(word_q) : beta_rd_word),
      .wr_data(param_data),
      .rd_data(beta_ram_data)
  );

  // The macro outputs are registered next to the RAMs before they fan out to
  // the sixteen lanes.
  always_ff @(posedge clk) begin
    gamma_rd_data <= gamma_ram_data;
    beta_rd_data  <= beta_ram_data;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial
    assert (Cfg.param_channels % VecLanes == 0 && Words >= 2 && (Words & (Words - 1)) == 0)
    else $fatal(1, "cmx_vec_params: channels must be sixteen times a power of two");

  assert property (@(posedge clk) disable iff (!rst_n) !(gamma_write && gamma_rd_en))
  else $error("cmx_vec_params: gamma read during the load");

  assert property (@(posedge clk) disable iff (!rst_n) !(beta_write && beta_rd_en))
  else $error("cmx_vec_params: beta read during the load");

  assert property (@(posedge clk) disable iff (!rst_n)
      param_valid |-> word_q < VecBeatCntWidth'(Words))
  else $error("cmx_vec_params: parameter beat past the buffer");

  // Set once the command's load is complete
  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (flush || cmd_start) loaded_q <= 1'b0;
    else if (load_final) loaded_q <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(param_valid && loaded_q))
  else $error("cmx_vec_params: parameter beat after the load");

  assert property (@(posedge clk) disable iff (!rst_n)
      param_valid && !beta_phase_q |-> param_word == VecBeatIdxWidth'(word_q))
  else $error("cmx_vec_params: gamma beat out of order");

  assert property (@(posedge clk) disable iff (!rst_n) param_valid |-> !$isunknown(param_err))
  else $error("cmx_vec_params: unknown error bit");
`endif

endmodule
