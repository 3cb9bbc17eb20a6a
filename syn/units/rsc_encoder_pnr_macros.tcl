# Encoder macro placement

# Strap clearance
source [file join [file dirname [file normalize [info script]]] .. strap_clear.tcl]

# Interleaver macros
# Both rows of the interleaver RAM sit side by side in the middle of the core with their pins
# down, clear of the port pins on all four edges.
set macro_width 236.8
set macro_height 336.46
set gap 40.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set center_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set center_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
set left [strap_clear [expr {$center_x - $macro_width - $gap / 2}] $macro_width]
set right [strap_clear [expr {$left + $macro_width + $gap}] $macro_width]
set bottom [expr {$center_y - $macro_height / 2}]

foreach row {0 1} x [list $left $right] {
  set name [format {u_encoder.u_ilv_ram.g_array.u_array.g_row\[%d\].g_col\[0\].u_cell.g_macro.u_macro} $row]
  place_macro -macro_name $name -location [list $x $bottom] -orientation R0
}
