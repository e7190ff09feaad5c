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
# the rest of each cycle. Up to 20% of the period is given to them for setup.
#
# A unit sits inside cmx_top on the same balanced clock tree as the units
# that drive and receive its ports. The delays are therefore taken from the
# clock at one register of the unit, which carries its insertion delay once
# clocks are propagated. Taken from the ideal edge, a unit whose own tree is
# 600 ps deep would fail hold on every input by that much. Before CTS the
# reference sees the ideal clock, so synthesis timing is unchanged.
set max_io_fraction 0.20
set data_inputs     [all_inputs -no_clocks]
set io_reference    [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay  -clock clk -max [expr {$clk_period * $max_io_fraction}] -reference_pin $io_reference $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * $max_io_fraction}] -reference_pin $io_reference [all_outputs]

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
