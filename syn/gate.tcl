# Gate-level netlist for simulation

yosys -import
package require json

set top $::env(GATE_TOP)
set netlist $::env(GATE_NETLIST)
set out $::env(GATE_OUT)
set cells ${top}_cells
set stdcell_lib $::env(PLATFORM_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib
source [file dirname [info script]]/macro_views.tcl
set macro_libs [macro_views lib typ_1p20V_25C]

# Rename the synthesized top so that a wrapper can take its name
foreach lib [concat $stdcell_lib $macro_libs] {
  read_liberty -lib $lib
}
read_verilog $netlist
hierarchy -check -top $top
yosys rename $top $cells
write_verilog -noattr -selected $out/$cells.v

# List the ports alone, because the JSON of the whole netlist is too large to parse in Tcl
delete $cells/c:*
opt_clean -purge $cells
select $cells
write_json -selected $out/${cells}_ports.json
select -clear

# Write a wrapper with the vector ports of the design
# Synthesis may split buses into one port per bit, which the testbenches cannot connect by name.
set handle [open $out/${cells}_ports.json]
set module [dict get [json::json2dict [read $handle]] modules $cells]
close $handle
set port_widths [dict create]
set port_directions [dict create]
set port_order {}
dict for {name port} [dict get $module ports] {
  if {[regexp {^(.*)\[([0-9]+)\]$} $name -> base index]} {
    set width [expr {$index + 1}]
  } else {
    set base $name
    set width [llength [dict get $port bits]]
  }
  if {![dict exists $port_widths $base]} {
    lappend port_order $base
    dict set port_widths $base 0
  }
  dict set port_widths $base [expr {max([dict get $port_widths $base], $width)}]
  dict set port_directions $base [dict get $port direction]
}
set declarations {}
foreach base $port_order {
  set width [dict get $port_widths $base]
  set range [expr {$width > 1 ? "\[[expr {$width - 1}]:0\] " : ""}]
  lappend declarations "    [dict get $port_directions $base] wire ${range}$base"
}
set connections {}
dict for {name port} [dict get $module ports] {
  if {[regexp {^(.*)\[([0-9]+)\]$} $name -> base index]} {
    lappend connections "      .\\$name ($base\[$index\])"
  } else {
    lappend connections "      .$name ($name)"
  }
}
set handle [open $out/$top.v w]
puts $handle "// Vector ports around the gate-level netlist, written by syn/gate.tcl\n"
puts $handle "module $top ("
puts $handle "[join $declarations ",\n"]\n);\n"
puts $handle "  $cells u_cells (\n[join $connections ",\n"]\n  );\n"
puts $handle "endmodule"
close $handle

# Replace each cell by its Liberty function for Verilator, keeping the units
# Verilator cannot read the sequential UDPs of the PDK cell models, and its module inlining step does not finish
# in useful time on a quarter of a million instances of a few cell modules. The clock gate has no function and is
# left out of the library, so a netlist that uses one fails the hierarchy check. The clean-up removes only cells
# without a load (the inverted state IQN that the Liberty view gives each flop).
design -reset
read_liberty -ignore_miss_func $stdcell_lib
foreach lib $macro_libs {
  read_liberty -lib $lib
}
read_verilog $out/$cells.v
hierarchy -check -top $cells
setattr -mod -set keep_hierarchy 1 * sg13g2_* %d
flatten -noscopeinfo
opt_clean -purge
yosys rename -enumerate -pattern _c%_
write_verilog -noattr $out/${cells}_functions.v
