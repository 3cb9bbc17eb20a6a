# LLR store macro placement at two steps a clock

# Strap clearance
source [file join [file dirname [file normalize [info script]]] .. strap_clear.tcl]

# Macro grid
# Each buffer's eight dual-port macros fill two rows of four that face each other with their
# pins across a channel, and the two buffers sit back to back. Banks 0 to 3 are in the outer row
# of their buffer and banks 4 to 7 in the inner row.
set macro_width 402.61
set macro_height 385.37
set margin 30.0
set back_gap 40.0

# Keep the column pitch a whole number of strap pitches, so that every column clears the straps
# as the first one does
set column_pitch [expr {12 * 37.8}]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
set left [strap_clear [expr {[$core xMin] / double($dbu) + 20.0}] $macro_width]
set channel [expr {($core_top - $core_bottom - 2 * $margin - 4 * $macro_height - $back_gap) / 2}]

set row_y [list [expr {$core_bottom + $margin}]]
lappend row_y [expr {[lindex $row_y 0] + $macro_height + $channel}]
lappend row_y [expr {[lindex $row_y 1] + $macro_height + $back_gap}]
lappend row_y [expr {[lindex $row_y 2] + $macro_height + $channel}]
set row_orient {MX R0 MX R0}

# Place every macro
foreach buffer {0 1} {
  for {set bank 0} {$bank < 8} {incr bank} {
    set grid_row [expr {2 * $buffer + ($buffer == 0 ? $bank / 4 : 1 - $bank / 4)}]
    set name [format {u_llr_store.g_buf\[%d\].g_bank\[%d\].u_ram.g_array.u_array} $buffer $bank]
    append name {.g_row\[0\].g_col\[0\].u_cell.g_macro.u_macro}
    place_macro -macro_name $name \
      -location [list [expr {$left + ($bank % 4) * $column_pitch}] [lindex $row_y $grid_row]] \
      -orientation [lindex $row_orient $grid_row]
  }
}
