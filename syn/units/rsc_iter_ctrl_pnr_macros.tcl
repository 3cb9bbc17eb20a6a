# Iteration controller macro placement

# Move a macro right until both of its side edges fall between the TopMetal1 straps
# A strap next to a macro edge runs through the macro halo of the power grid and loses its vias
# down to the Metal1 rails (PDN-0110). The straps alternate VDD and VSS every 37.8 um and start
# 12.5 um right of the core edge, 2.2 um wide.
proc strap_clear {x width} {
  set block [ord::get_db_block]
  set first [expr {[[$block getCoreArea] xMin] / double([$block getDbUnitsPerMicron]) + 12.5}]
  set pitch 37.8
  set rest [expr {fmod($width + $pitch / 2, $pitch) - $pitch / 2}]
  set offset [expr {$first + 1.1 + $pitch / 2 - $rest / 2}]
  return [expr {$offset + $pitch * ceil(($x - $offset) / $pitch)}]
}

# Extrinsic array macros
# The outer to inner array is a row along the bottom with its pins up, and the inner to outer
# array a row along the top with its pins down, so the decision memory flops fill the middle. A
# margin of 100 um to the core edge keeps the port pins routable behind the rows.
set macro_width 236.8
set macro_height 336.46
set gap 40.0
set margin 100.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set row_width [expr {8 * $macro_width + 7 * $gap}]
set start [expr {($core_left + $core_right - $row_width) / 2}]

set bottom [expr {[$core yMin] / double($dbu) + $margin}]
set top [expr {[$core yMax] / double($dbu) - $margin - $macro_height}]

# Place both rows
set x $start
for {set bank 0} {$bank < 8} {incr bank} {
  set x [strap_clear $x $macro_width]
  foreach array {u_e_o2i u_e_i2o} y [list $bottom $top] orient {MX R0} {
    set name [format {%s.g_bank\[%d\].u_ram.g_array.u_array.g_row\[0\].g_col\[0\].u_cell.g_macro.u_macro} \
      $array $bank]
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
  }
  set x [expr {$x + $macro_width + $gap}]
}
