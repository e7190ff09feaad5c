# ============================================================================
# cmx_pe_array_pins.tcl : array pins beside the PE rows and columns
# ============================================================================
# A row and its flags enter beside the a_in pins of their row, and a B
# column beside the b_in pins of its column (block pin regions of
# cmx_pe/pins.tcl). The drain leaves at the bottom, below the drain FIFO,
# and the control pins at the bottom of the left side.
source [file join [file dirname [info script]] cmx_pe_array_grid.tcl]

set block [ord::get_db_block]
set dim   $cmx_grid::dim

set a_pins       {}
set flag_pins    {}
set b_pins       {}
set drain_pins   {}
set control_pins {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[regexp {^wf_(a|flags|b)\[([0-9]+)\]$} $name -> bus bit]} {
    lappend ${bus}_pins [list $bit $name]
  } elseif {[string match dr_* $name] && $name ne "dr_ready"} {
    lappend drain_pins $name
  } elseif {[$bterm getSigType] ne "POWER" && [$bterm getSigType] ne "GROUND"} {
    lappend control_pins $name
  }
}

# Bits of one row or column, in bus order
proc cmx_slice {pins width index} {
  set names {}
  foreach pin [lsort -integer -index 0 $pins] {
    if {[lindex $pin 0] / $width == $index} {
      lappend names [lindex $pin 1]
    }
  }
  return $names
}

set flag_bits [expr {[llength $flag_pins] / $dim}]
for {set row 0} {$row < $dim} {incr row} {
  set y [cmx_grid::pe_y $row]
  set_io_pin_constraint -region left:[expr {$y + 10}]-[expr {$y + 22}] \
    -pin_names [concat [cmx_slice $a_pins 8 $row] [cmx_slice $flag_pins $flag_bits $row]]
}

for {set col 0} {$col < $dim} {incr col} {
  set x [cmx_grid::pe_x $col]
  set_io_pin_constraint -region top:[expr {$x + 7}]-[expr {$x + 12}] -pin_names [cmx_slice $b_pins 8 $col]
}

set_io_pin_constraint -region left:3-[expr {$cmx_grid::origin_y - 3}] -pin_names $control_pins
set_io_pin_constraint -region bottom:*                           -pin_names $drain_pins
