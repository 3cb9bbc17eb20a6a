# Decision memory macro placement

# Strap clearance
source [file join [file dirname [file normalize [info script]]] .. strap_clear.tcl]

# Macro grid
# Each buffer is a column of its eight banks. Banks 2k and 2k + 1 face each other with their pins
# across a channel of cells, and the pairs sit back to back. The macros block Metal2 and Metal3
# and nearly all of Metal4, so every vertical wire between the channels runs in the margins and
# the spine between the columns.
set macro_width 784.48
set macro_height 64.36
set margin 60.0
set spine 220.0
set channel 200.0
set back_gap 20.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

set column_x [list [strap_clear [expr {$core_left + $margin}] $macro_width]]
lappend column_x [strap_clear [expr {[lindex $column_x 0] + $macro_width + $spine}] $macro_width]

# Center the pairs vertically
set pair_height [expr {2 * $macro_height + $channel}]
set stack_height [expr {4 * $pair_height + 3 * $back_gap}]
set bottom [expr {$core_bottom + ($core_top - $core_bottom - $stack_height) / 2}]

# Place every macro
foreach buffer {0 1} {
  for {set bank 0} {$bank < 8} {incr bank} {
    set pair [expr {$bank / 2}]
    set pair_y [expr {$bottom + $pair * ($pair_height + $back_gap)}]
    if {$bank % 2 == 0} {
      set y $pair_y
      set orient MX
    } else {
      set y [expr {$pair_y + $macro_height + $channel}]
      set orient R0
    }
    set name [format {g_buffer\[%d\].g_bank\[%d\].u_ram.g_array.u_array} $buffer $bank]
    append name {.g_row\[0\].g_col\[0\].u_cell.g_macro.u_macro}
    place_macro -macro_name $name -location [list [lindex $column_x $buffer] $y] -orientation $orient
  }
}

# Keep cells out of the gaps between the backs of two pairs, which no wire can leave vertically
foreach x $column_x {
  for {set pair 0} {$pair < 3} {incr pair} {
    set gap_y [expr {$bottom + $pair * ($pair_height + $back_gap) + $pair_height}]
    odb::dbBlockage_create $block [expr {round($x * $dbu)}] [expr {round($gap_y * $dbu)}] \
      [expr {round(($x + $macro_width) * $dbu)}] [expr {round(($gap_y + $back_gap) * $dbu)}]
  }
}
