# ============================================================================
# constraint.sdc : 400 MHz clock and port delays
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Reference clock pin
# ----------------------------------------------------------------------------
# A unit sits inside its block on the same balanced clock tree as the units
# that drive and receive its ports. The delays are therefore taken from the
# clock at one register of the design, which carries its insertion delay
# once clocks are propagated. Taken from the ideal edge, a unit whose own
# tree is 600 ps deep would fail hold on every input by that much. Before
# CTS the reference sees the ideal clock, so synthesis timing is unchanged.
set data_inputs  [all_inputs -no_clocks]
set io_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# ----------------------------------------------------------------------------
# Setup budget
# ----------------------------------------------------------------------------
# A port time is the latest arrival at the port after the reference clock.
# An input delay is that time, and an output delay is the rest of the
# period. A block top or hardened block leaves 20% of the period on each
# side to the logic outside it. A unit port takes the time of its net, which
# the driving unit must meet and every receiver assumes. A port on a
# combinational chain through units is listed with its hop h and has the
# time chain_start + h * chain_step. Every unlisted port has the half
# period. credit_return of cmx_vec_agen has hop 3, the first past the half
# period, because it is driven by credit gates in cmx_vec_top whose inputs
# have the half period.
set block_tops       {cmx_top cmx_vec_top}
set hardened_blocks  {cmx_pe cmx_post_lane cmx_vec_stats_lane cmx_vec_out_lane}
set block_io_time    [expr {$clk_period * 0.20}]
set unit_default     [expr {$clk_period * 0.50}]
set chain_start      500
set chain_step       300

set port_hops [dict create \
  cmx_csr            {abort 0 seq_aborting 1 seq_idle 1} \
  cmx_seq            {abort 0 cmd 0 flush 0 tok_o_valid 0 halt 1 desc_req_valid 1 seq_aborting 1
                      seq_idle 1 wr_idle 2 desc_req_ready 3} \
  cmx_rd_mux         {req_valid 2 req_ready 3} \
  cmx_agen_a         {cmd 0 flush 0 halt 1 req_valid 2 req_ready 3 ent_valid 4} \
  cmx_agen_b         {cmd 0 flush 0 halt 1 credit_ret 2 req_valid 2 req_ready 3 ent_valid 4} \
  cmx_stage_a        {cmd 0 flush 0 col_last 0 col_valid 0 col_ready 1 ent_valid 4} \
  cmx_stage_b        {cmd 0 flush 0 row_valid 0 row_ready 1 credit_ret 2 ent_valid 4} \
  cmx_feed           {cmd 0 flush 0 a_col_last 0 a_col_valid 0 b_row_valid 0 a_col_ready 1
                      b_row_ready 1} \
  cmx_pe_array       {flush 0 dr_last 0 dr_valid 0} \
  cmx_post           {cmd 0 flush 0 tok_valid 0 dr_last 0 dr_valid 0} \
  cmx_writer         {cmd 0 flush 0 halt 1 idle 2 wr_req_valid 2} \
  cmx_vec_seq        {abort 0 cmd 0 pload_valid 0 row_a_valid 0 row_b_valid 0 halt 1
                      desc_req_valid 1 seq_aborting 1 seq_idle 1 stats_pop 2 wr_idle 2
                      desc_req_ready 3 pload_ready 4 row_a_ready 4 row_b_ready 4} \
  cmx_vec_agen       {cmd 0 pload_valid 0 row_valid 0 tag_ready 0 halt 1 credit_return 3
                      req_valid 2 req_ready 3 pload_ready 4 row_ready 4 tag_valid 4} \
  cmx_vec_rsp_fifo   {pop_valid 0} \
  cmx_vec_unpack     {beat_valid 0 cmd 0 emit_allow 0 slice 0 tag 0 tag_valid 0 slice_valid 1} \
  cmx_vec_stats      {cmd 0} \
  cmx_vec_rowmath    {cmd 0 stats_pop 2} \
  cmx_vec_params     {cmd 0} \
  cmx_vec_out        {cmd 0 emit_allow 0 slice 0 slice_valid 1 stats_pop 2} \
  cmx_vec_writer     {cmd 0 wr_req_ready 0 halt 1 idle 2 wr_req_valid 2}]

# Bus bits take the time of their bus
proc port_time {design port direction} {
  global clk_period block_tops hardened_blocks block_io_time
  global unit_default chain_start chain_step port_hops
  if {$design in $block_tops || $design in $hardened_blocks} {
    if {$direction eq "input"} {
      return $block_io_time
    }
    return [expr {$clk_period - $block_io_time}]
  }
  regsub {\[[0-9]+\]$} [get_name $port] {} name
  if {[dict exists $port_hops $design $name]} {
    return [expr {$chain_start + [dict get $port_hops $design $name] * $chain_step}]
  }
  return $unit_default
}

set design        [current_design]
set input_groups  [dict create]
set output_groups [dict create]
foreach port $data_inputs {
  dict lappend input_groups [port_time $design $port input] $port
}
foreach port [all_outputs] {
  dict lappend output_groups [port_time $design $port output] $port
}
dict for {time ports} $input_groups {
  set_input_delay -clock clk -max $time -reference_pin $io_reference $ports
}
dict for {time ports} $output_groups {
  set_output_delay -clock clk -max [expr {$clk_period - $time}] -reference_pin $io_reference $ports
}

# ----------------------------------------------------------------------------
# Hold budget
# ----------------------------------------------------------------------------
# Every output must hold its old value for hold_budget after the reference
# clock, and every input assumes exactly that as its minimum delay, so the
# two unit runs of a boundary check one path between them. hold_skew covers
# the clock skew between the reference registers of two units. It applies
# to every hold check, the output check included, so the output minimum
# delay gives it back there and the driver supplies hold_budget, not more.
set hold_budget 50
set hold_skew   25

set_clock_uncertainty -hold $hold_skew [all_clocks]
set_input_delay  -clock clk -min $hold_budget -reference_pin $io_reference $data_inputs
set_output_delay -clock clk -min [expr {$hold_skew - $hold_budget}] -reference_pin $io_reference [all_outputs]
