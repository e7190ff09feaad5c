# ============================================================================
# cmx_pe_array_grid.tcl : cmx_pe blocks of the array at a fixed pitch
# ============================================================================
# The origin and pitch are multiples of 2.16 um, which holds whole M4 and M5
# tracks, placement sites and rows, so the mirrored block pins land on parent
# tracks. The channels are 4.32 um between columns and 6.48 um between rows,
# where the control copies, the clock tree and the hold buffers are placed.
namespace eval cmx_grid {
  variable origin_x 12.96
  variable origin_y 30.24
  variable pitch_x  36.72
  variable pitch_y  38.88
  variable pes      {}
  variable dim      0

  # Row 0 is at the top, where B enters, and the drain leaves at the bottom
  proc pe_x {col} {
    variable origin_x
    variable pitch_x
    expr {$origin_x + $col * $pitch_x}
  }

  proc pe_y {row} {
    variable origin_y
    variable pitch_y
    variable dim
    expr {$origin_y + ($dim - 1 - $row) * $pitch_y}
  }

  # PE instances by row and column
  set block [ord::get_db_block]
  set dbu   [$block getDbUnitsPerMicron]
  set pes   {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock] && [regexp {g_row\D*(\d+)\D+g_col\D*(\d+)} [$inst getName] -> row col]} {
      dict set pes $row $col $inst
    }
  }
  set dim [dict size $pes]
  if {$dim == 0} {
    error "no cmx_pe block instance found"
  }

  dict for {row columns} $pes {
    dict for {col inst} $columns {
      $inst setOrient R0
      $inst setLocation [expr {round([pe_x $col] * $dbu)}] [expr {round([pe_y $row] * $dbu)}]
      $inst setPlacementStatus FIRM
    }
  }
}
