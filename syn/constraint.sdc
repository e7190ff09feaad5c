# ============================================================================
# constraint.sdc : 400 MHz clock and port delays
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# The block sits beside the scratchpad and the tile interconnect, which own
# the rest of each cycle. Up to 20% of the period is given to them for setup
# and 5% is assumed for hold, so both checks see a bounded external path.
set max_io_fraction 0.20
set min_io_fraction 0.05
set data_inputs     [all_inputs -no_clocks]

set_input_delay  -clock clk -max [expr {$clk_period * $max_io_fraction}] $data_inputs
set_input_delay  -clock clk -min [expr {$clk_period * $min_io_fraction}] $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * $max_io_fraction}] [all_outputs]
set_output_delay -clock clk -min [expr {$clk_period * $min_io_fraction}] [all_outputs]
