# Iteration controller pin placement

# Keep the pins where the edge meets a band of cells
# A pin beside a macro that stands close to the core edge would have to run along the macro in a
# narrow margin before it reaches a cell, which is where global routing overflowed. Every edge
# segment that faces such a macro, widened by the clearance, is excluded, and so is every opening
# left between them that is narrower than min_opening.
set reach 100.0
set clearance 10.0
set min_opening 60.0

set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set die [$block getDieArea]
set core [$block getCoreArea]
set die_width [expr {[$die dx] / $dbu}]
set die_height [expr {[$die dy] / $dbu}]

# Collect the macro spans along each edge
set spans [dict create left {} right {} bottom {} top {}]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set x_min [expr {[$box xMin] / $dbu}]
  set x_max [expr {[$box xMax] / $dbu}]
  set y_min [expr {[$box yMin] / $dbu}]
  set y_max [expr {[$box yMax] / $dbu}]
  if {$x_min - [$core xMin] / $dbu < $reach} {
    dict lappend spans left [list $y_min $y_max]
  }
  if {[$core xMax] / $dbu - $x_max < $reach} {
    dict lappend spans right [list $y_min $y_max]
  }
  if {$y_min - [$core yMin] / $dbu < $reach} {
    dict lappend spans bottom [list $x_min $x_max]
  }
  if {[$core yMax] / $dbu - $y_max < $reach} {
    dict lappend spans top [list $x_min $x_max]
  }
}

# Exclude all but the wide openings
set excludes {}
foreach edge {left right bottom top} length [list $die_height $die_height $die_width $die_width] {
  set start 0.0
  set openings {}
  foreach span [lsort -real -index 0 [dict get $spans $edge]] {
    lassign $span low high
    set low [expr {$low - $clearance}]
    if {$low > $start} {
      lappend openings [list $start $low]
    }
    set start [expr {max($start, $high + $clearance)}]
  }
  lappend openings [list $start $length]

  set closed 0.0
  foreach opening $openings {
    lassign $opening low high
    if {$high - $low < $min_opening} {
      continue
    }
    if {$low > $closed} {
      lappend excludes -exclude [format {%s:%.2f-%.2f} $edge $closed $low]
    }
    puts [format {Pins allowed on the %s edge from %.2f to %.2f um} $edge $low $high]
    set closed $high
  }
  if {$closed < $length} {
    lappend excludes -exclude [format {%s:%.2f-%.2f} $edge $closed $length]
  }
}

# Hand the exclusions to place_pins, which the flow calls with PLACE_PINS_ARGS after this script
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excludes]
