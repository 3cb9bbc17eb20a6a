# LLR store macro placement

# Macro grid
# Each bank is a column, and the rows hold buffer 0 row 0, buffer 0 row 1, buffer 1 row 0 and
# buffer 1 row 1 from the bottom. The rows of a buffer face each other with their pins, so each
# buffer gets one channel, and the rows of different buffers sit back to back.
set macro_width 146.88
set macro_height 336.46
set left 40.0
set column_pitch [expr {$macro_width + 43.5}]
set channel 47.0
set back_gap 40.0

set row_y [list 40.0]
lappend row_y [expr {[lindex $row_y 0] + $macro_height + $channel}]
lappend row_y [expr {[lindex $row_y 1] + $macro_height + $back_gap}]
lappend row_y [expr {[lindex $row_y 2] + $macro_height + $channel}]
set row_orient {MX R0 MX R0}

# Place every macro
foreach buffer {0 1} {
  for {set bank 0} {$bank < 8} {incr bank} {
    foreach row {0 1} {
      set grid_row [expr {2 * $buffer + $row}]
      set name [format {u_llr_store.g_buf\[%d\].g_bank\[%d\].u_ram.g_array.u_array} $buffer $bank]
      append name [format {.g_row\[%d\].g_col\[0\].u_cell.g_macro.u_macro} $row]
      place_macro -macro_name $name \
        -location [list [expr {$left + $bank * $column_pitch}] [lindex $row_y $grid_row]] \
        -orientation [lindex $row_orient $grid_row]
    }
  }
}
