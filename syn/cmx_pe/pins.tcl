# ============================================================================
# pins.tcl : cmx_pe block pins on the sides of their neighbours
# ============================================================================
# Each link leaves on the side opposite its input, at the same offset, so
# that blocks placed at the grid pitch of cmx_pe_array join with straight
# wires. Control and clock enter at the top left, beside the group copies
# in the channel above the row.
set block [ord::get_db_block]
set mirrored {}
set left_pins {}
set b_pins {}
set shadow_pins {}

foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[regexp {^(a|flags|b|shadow|shadow_nan)_in(\[[0-9]+\])?$} $name -> link bit]} {
    lappend mirrored $name ${link}_out$bit
    switch $link {
      a - flags { lappend left_pins $name }
      b         { lappend b_pins $name }
      default   { lappend shadow_pins $name }
    }
  }
}

set_io_pin_constraint -region top:1.5-5.5    -pin_names {clk rst_n flush shift}
set_io_pin_constraint -region bottom:1.5-5.5 -pin_names {capture}
set_io_pin_constraint -region left:10-22     -pin_names $left_pins
set_io_pin_constraint -region top:7-12       -pin_names $b_pins
set_io_pin_constraint -region top:13-31      -pin_names $shadow_pins
set_io_pin_constraint -mirrored_pins $mirrored
