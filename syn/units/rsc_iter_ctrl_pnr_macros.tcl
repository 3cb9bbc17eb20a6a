# Iteration controller macro placement

# Strap clearance
source [file join [file dirname [file normalize [info script]]] .. strap_clear.tcl]

# Macro columns
# The extrinsic array macros stand in the outer columns, one bank above the other, with their
# pins toward a band of cells across the middle of the core. The decision memory fills the
# middle column with facing pairs, the two macros of a bank around one channel, buffer 0 below
# the band and buffer 1 above it, so each half of the column is as tall as an extrinsic macro.
set ext_width 416.64
set ext_height 618.3
set dec_width 596.48
set dec_height 118.78
set margin 32.0
set gap 40.0
set back_gap 40.0
set channel [expr {($ext_height - $back_gap - 4 * $dec_height) / 2}]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set left [strap_clear [expr {[$core xMin] / double($dbu) + $margin}] $ext_width]
set middle [strap_clear [expr {$left + $ext_width + $gap}] $dec_width]
set right [strap_clear [expr {$middle + $dec_width + $gap}] $ext_width]
set bottom [expr {[$core yMin] / double($dbu) + $margin}]
set top [expr {[$core yMax] / double($dbu) - $margin - $ext_height}]

# Place the extrinsic arrays
foreach array {u_e_o2i u_e_i2o} x [list $left $right] {
  foreach bank {0 1} y [list $bottom $top] orient {MX R0} {
    set name [format {%s.g_bank\[%d\].u_ram.g_array.u_array.g_row\[0\].g_col\[0\].u_cell.g_macro.u_macro} \
      $array $bank]
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
  }
}

# Place the decision memory
foreach buffer {0 1} base [list $bottom $top] {
  foreach bank {0 1} {
    set y [expr {$base + $bank * (2 * $dec_height + $channel + $back_gap)}]
    foreach column {0 1} orient {MX R0} {
      set name [format {u_dec_mem.g_buffer\[%d\].g_bank\[%d\].u_ram.g_array.u_array} $buffer $bank]
      append name [format {.g_row\[0\].g_col\[%d\].u_cell.g_macro.u_macro} $column]
      place_macro -macro_name $name -location [list $middle $y] -orientation $orient
      set y [expr {$y + $dec_height + $channel}]
    }
  }
}
