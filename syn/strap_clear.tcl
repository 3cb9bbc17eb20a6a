# Macro placement next to the power straps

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
