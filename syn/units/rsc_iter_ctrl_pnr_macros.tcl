# Iteration controller macro placement

# Strap clearance
source [file join [file dirname [file normalize [info script]]] .. strap_clear.tcl]

# Macro blocks
# The extrinsic array macros stand in two rows on the left, with their pins toward a band of cells
# that runs from the left core edge to a vertical spine. The decision memory fills a column on
# the right, with the two buffers of each bank and column facing each other across a band that
# runs from the spine to the right core edge. Every band thus ends at a core edge, where its port
# pins are placed, and no wire has to pass between the macros of a row.
set ext_width 416.64
set ext_height 618.3
set dec_width 596.48
set dec_height 118.78
set margin 30.0
set spine 100.0
set back_gap 20.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
set ext_left [strap_clear [expr {[$core xMin] / double($dbu) + $margin}] $ext_width]
set ext_right [strap_clear [expr {$ext_left + $ext_width}] $ext_width]
set dec_left [strap_clear [expr {$ext_right + $ext_width + $spine}] $dec_width]
set bottom [expr {$core_bottom + $margin}]
set top [expr {$core_top - $margin - $ext_height}]
set dec_band [expr {($core_top - $core_bottom - 2 * $margin - 8 * $dec_height - 3 * $back_gap) / 4}]

# Place the extrinsic arrays
foreach array {u_e_o2i u_e_i2o} y [list $bottom $top] orient {MX R0} {
  foreach bank {0 1} x [list $ext_left $ext_right] {
    set name [format {%s.g_bank\[%d\].u_ram.g_array.u_array.g_row\[0\].g_col\[0\].u_cell.g_macro.u_macro} \
      $array $bank]
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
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
      set y [expr {$y + $dec_height + ($buffer == 0 ? $dec_band : $back_gap)}]
    }
  }
}
