# Iteration controller macro placement at two steps a clock

# Strap clearance
source [file join [file dirname [file normalize [info script]]] .. strap_clear.tcl]

# Macro blocks
# Each extrinsic array bank is four dual-port macros. The arrays fill a grid of four columns on
# the left, the outer to inner array in the bottom two rows and the inner to outer array in the
# top two, and the rows of an array face each other with their pins across a band of cells that
# runs from the left core edge to the spine. Bank b takes columns 2b and 2b + 1, with macros 0
# and 1 in the outer row. The decision memory column on the right is placed as at one step a
# clock.
set ext_width 402.61
set ext_height 385.37
set dec_width 596.48
set dec_height 118.78
set margin 30.0
set spine 100.0
set back_gap 40.0
set dec_gap 20.0

# Keep the column pitch a whole number of strap pitches, so that every column clears the straps
# as the first one does
set column_pitch [expr {12 * 37.8}]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
set ext_left [strap_clear [expr {[$core xMin] / double($dbu) + $margin}] $ext_width]
set ext_end [expr {$ext_left + 3 * $column_pitch + $ext_width}]
set dec_left [strap_clear [expr {$ext_end + $spine}] $dec_width]
set bottom [expr {$core_bottom + $margin}]
set channel [expr {($core_top - $core_bottom - 2 * $margin - 4 * $ext_height - $back_gap) / 2}]
set dec_band [expr {($core_top - $core_bottom - 2 * $margin - 8 * $dec_height - 3 * $dec_gap) / 4}]

set row_y [list $bottom]
lappend row_y [expr {[lindex $row_y 0] + $ext_height + $channel}]
lappend row_y [expr {[lindex $row_y 1] + $ext_height + $back_gap}]
lappend row_y [expr {[lindex $row_y 2] + $ext_height + $channel}]
set row_orient {MX R0 MX R0}

# Place the extrinsic arrays
foreach array {u_e_o2i u_e_i2o} rows {{0 1} {3 2}} {
  foreach bank {0 1} {
    for {set row 0} {$row < 4} {incr row} {
      set grid_row [lindex $rows [expr {$row / 2}]]
      set column [expr {2 * $bank + $row % 2}]
      set name [format {%s.g_bank\[%d\].u_ram.g_array.u_array} $array $bank]
      append name [format {.g_row\[%d\].g_col\[0\].u_cell.g_macro.u_macro} $row]
      place_macro -macro_name $name \
        -location [list [expr {$ext_left + $column * $column_pitch}] [lindex $row_y $grid_row]] \
        -orientation [lindex $row_orient $grid_row]
    }
  }
}

# Place the decision memory
# The bands hold bank 0 and bank 1 of column 0, then bank 0 and bank 1 of column 1, from the
# bottom, so each bank select of the read mux spans two neighbouring bands.
set y $bottom
foreach column {0 1} {
  foreach bank {0 1} {
    foreach buffer {0 1} orient {MX R0} {
      set name [format {u_dec_mem.g_buffer\[%d\].g_bank\[%d\].u_ram.g_array.u_array} $buffer $bank]
      append name [format {.g_row\[0\].g_col\[%d\].u_cell.g_macro.u_macro} $column]
      place_macro -macro_name $name -location [list $dec_left $y] -orientation $orient
      set y [expr {$y + $dec_height + ($buffer == 0 ? $dec_band : $dec_gap)}]
    }
  }
}
