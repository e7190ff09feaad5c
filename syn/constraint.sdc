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
#
# A unit sits inside cmx_top on the same balanced clock tree as the units
# that drive and receive its ports. The delays are therefore taken from the
# clock at one register of the unit, which carries its insertion delay once
# clocks are propagated. Taken from the ideal edge, a unit whose own tree is
# 600 ps deep would fail hold on every input by that much. Before CTS the
# reference sees the ideal clock, so synthesis timing is unchanged.
set max_io_fraction 0.20
set min_io_fraction 0.05
set data_inputs     [all_inputs -no_clocks]
set io_reference    [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay  -clock clk -max [expr {$clk_period * $max_io_fraction}] -reference_pin $io_reference $data_inputs
set_input_delay  -clock clk -min [expr {$clk_period * $min_io_fraction}] -reference_pin $io_reference $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * $max_io_fraction}] -reference_pin $io_reference [all_outputs]
set_output_delay -clock clk -min [expr {$clk_period * $min_io_fraction}] -reference_pin $io_reference [all_outputs]
