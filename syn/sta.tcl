# Timing of the synthesized netlist at the slow corner

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set platform $::env(PLATFORM_DIR)

# Read the cell and macro views
source [file dirname [info script]]/macro_views.tcl
read_timing_views $platform $out

# Read the timing models of engines that a split build left as black boxes
foreach model [expr {[info exists ::env(SYNTH_MODELS)] ? $::env(SYNTH_MODELS) : ""}] {
  read_lef $model.lef
  read_liberty $model.lib
  puts "engine model $model"
}

# Read the netlist and constraints
read_verilog $out/$top.v
link_design $top
read_sdc [file dirname [info script]]/rsc.sdc

# Reset the timing of rst_n only after placement
# The reset net is one unbuffered fanout of every control flop until the flow buffers it, so its
# synthesis-time delay means nothing. The flow times it after placement with the same SDC.
set_false_path -from [get_ports rst_n]

# Buffer high-fanout nets and repair slew and capacitance before placement
# Synthesis maps each module on its own, so a select that fans out across a module boundary is
# unbuffered in the netlist. The repair adds buffer trees and sizes drivers with zero wire load,
# and changes no logic, so a path that still fails here has too much logic for the clock.
set_dont_use [get_lib_cells {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}]
repair_design -pre_placement
puts "repair done"

# Path groups, each path in one group
# Paths that start at a macro get their own group, because macro read data arrives late and must
# be registered before any further logic. The macros count as registers in STA, so their pins are
# kept out of the register groups.
set macros [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
set macro_names [dict create]
foreach macro $macros {
  dict set macro_names [get_full_name $macro] 1
}
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set register_clocks [all_registers -clock_pins]
set flop_clocks {}
foreach pin $register_clocks {
  if {![dict exists $macro_names [file dirname [get_full_name $pin]]]} {
    lappend flop_clocks $pin
  }
}
set flop_data {}
foreach pin [all_registers -data_pins] {
  if {![dict exists $macro_names [file dirname [get_full_name $pin]]]} {
    lappend flop_data $pin
  }
}
if {[llength $macros] > 0} {
  set macro_inputs {}
  foreach pin [get_pins -of_objects $macros -filter "direction == input"] {
    if {![regexp {/[AB]_(DLY|BIST_\w+)(\[[0-9]+\])?$} [get_full_name $pin]]} {
      lappend macro_inputs $pin
    }
  }
  group_path -name macro_read -from $macros
  group_path -name macro_write -from [concat $data_inputs $register_clocks] -to $macro_inputs
}
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name in2reg -from $data_inputs -to $flop_data
group_path -name reg2out -from $flop_clocks -to [all_outputs]
puts "macro instances [llength $macros]"

# Group the engine loops by the unit that holds the endpoint
# A group takes the flop to flop paths into its unit's flops, so that the add-compare-select
# loops, the register exchange and the output calculation each get their own worst paths.
set loop_units {
  metric_acs {/u_metric_manager/}
  htu {/u_htu/}
  rtu {/u_rtu/}
  output_calc {/u_output_calc/}
  map_recursion {/u_(forward|backward_even|backward_odd)/}
}
set unit_data [dict create]
foreach pin $flop_data {
  set name /[get_full_name $pin]
  foreach {group pattern} $loop_units {
    if {[regexp $pattern $name]} {
      dict lappend unit_data $group $pin
      break
    }
  }
}
foreach {group pattern} $loop_units {
  if {[dict exists $unit_data $group]} {
    group_path -name $group -from $flop_clocks -to [dict get $unit_data $group]
    puts "group $group endpoints [llength [dict get $unit_data $group]]"
  } else {
    puts "group $group endpoints 0"
  }
}

# Summary
puts "worst setup slack [format %.3f [sta::worst_slack -max]] ns"
puts "worst hold slack [format %.3f [sta::worst_slack -min]] ns"
report_tns

# Worst setup paths of each group, then hold
puts "setup paths"
report_checks -path_delay max -group_path_count 10 -fields {slew cap fanout} -digits 3
puts "hold paths"
report_checks -path_delay min -group_path_count 3 -digits 3

# Slack of every setup endpoint, for the figures by unit
report_checks -path_delay max -group_path_count 100000000 -format end -digits 3 \
  > $out/endpoints.rpt

# Worst path into each unit, the lanes and banks of an array counted as one unit
set handle [open $out/endpoints.rpt]
set worst_in_unit [dict create]
while {[gets $handle line] >= 0} {
  if {[regexp {^(\S+) .* (-?[0-9.]+) \((VIOLATED|MET)\)$} $line -> pin slack]} {
    set unit [join [lrange [split $pin /] 0 end-2] /]
    regsub -all {\[[0-9]+\]} [join [lrange [split $unit /] 0 2] /] {[*]} unit
    if {![dict exists $worst_in_unit $unit] || $slack < [lindex [dict get $worst_in_unit $unit] 1]} {
      dict set worst_in_unit $unit [list $pin $slack]
    }
  }
}
close $handle
set unit_report [open $out/unit_paths.rpt w]
close $unit_report
dict for {unit entry} $worst_in_unit {
  set name [string map {[ \\[ ] \\]} [lindex $entry 0]]
  if {[string first / $name] < 0} {
    set point [get_ports $name]
  } else {
    set point [get_pins $name]
  }
  report_checks -path_delay max -to $point -fields {fanout} -digits 3 >> $out/unit_paths.rpt
}
puts "end of timing report"
