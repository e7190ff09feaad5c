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
# The two block tops sit beside the scratchpad and the tile interconnect,
# which own up to 20% of the period on each side. A hardened block takes
# the same share, because its parent times every path through its pins
# with the abstract of the block, and its only neighbours are in the parent.
#
# Every other design is a unit. Each net between two units has one boundary
# time, which is both the latest arrival that the driving unit must meet at
# its output and the input delay that the receiving unit assumes, so the two
# runs of a boundary add up to one check of the period. A net that starts a
# combinational path through another unit has hop 0, and the net that such
# a path drives has the hop of its input plus one. Hop h is at
# chain_start + h * chain_step, so a unit passing a hop on gets chain_step.
# A port that is not listed has the half period, and a unit input fed by a
# block input is never given less than the 20% of the block. A net that no
# receiver passes on is left unlisted where the half period is later than
# its hop, to give the unit that drives it more time. The credit return of
# the vector address generators is one hop past the half period, as the
# credit gates of cmx_vec_top sit before it.
set block_tops       {cmx_top cmx_vec_top}
set hardened_blocks  {cmx_pe cmx_post_lane cmx_vec_stats_lane cmx_vec_out_lane}
set block_io_time    [expr {$clk_period * 0.20}]
set unit_default     [expr {$clk_period * 0.50}]
set chain_start      500
set chain_step       300

set port_hops [dict create \
  cmx_csr            {abort 0 seq_aborting 1 seq_idle 1} \
  cmx_seq            {abort 0 cmd 0 flush 0 tok_o_valid 0 halt 1 desc_req_valid 1 seq_aborting 1
                      seq_idle 1 tok_o_ready 1 wr_idle 2 desc_req_ready 3} \
  cmx_rd_mux         {req_valid 2 req_ready 3} \
  cmx_agen_a         {cmd 0 flush 0 halt 1 req_valid 2 req_ready 3 ent_valid 4} \
  cmx_agen_b         {cmd 0 flush 0 halt 1 credit_ret 2 req_valid 2 req_ready 3 ent_valid 4} \
  cmx_stage_a        {cmd 0 flush 0 col_last 0 col_valid 0 col_ready 1 ent_valid 4} \
  cmx_stage_b        {cmd 0 flush 0 row_valid 0 row_ready 1 credit_ret 2 ent_valid 4} \
  cmx_feed           {cmd 0 flush 0 a_col_last 0 a_col_valid 0 b_row_valid 0 a_col_ready 1
                      b_row_ready 1} \
  cmx_pe_array       {flush 0 dr_last 0 dr_valid 0 dr_ready 1} \
  cmx_post           {cmd 0 flush 0 tok_valid 0 dr_last 0 dr_valid 0 dr_ready 1 tok_ready 1} \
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

proc fixed_share {design} {
  global block_tops hardened_blocks
  return [expr {$design in $block_tops || $design in $hardened_blocks}]
}

# Bus bits take the time of their bus
proc port_time {design port} {
  global block_io_time unit_default chain_start chain_step port_hops
  if {[fixed_share $design]} {
    return $block_io_time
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
  dict lappend input_groups [port_time $design $port] $port
}
foreach port [all_outputs] {
  set time [port_time $design $port]
  if {[fixed_share $design]} {
    set time [expr {$clk_period - $block_io_time}]
  }
  dict lappend output_groups $time $port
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
