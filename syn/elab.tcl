# Elaboration checks

yosys -import

set top $::env(ELAB_TOP)

# Macros are black boxes from their liberty views
source [file dirname [info script]]/macro_views.tcl
foreach lib [macro_views lib typ_1p20V_25C] {
  read_liberty -lib $lib
}

# Read the whole design
set slang_args [list -D SYNTHESIS --ignore-assertions --top $top -f $::env(ELAB_FILELIST)]
foreach param $::env(ELAB_PARAMS) {
  lappend slang_args -G $param
}
read_slang {*}$slang_args
hierarchy -check -top $top

# Find variables nothing assigns
# The slang frontend ties such a variable to x through a buffer, which the check pass accepts,
# so the buffers are searched for in the netlist text instead.
set rtlil_path [file join $::env(TMPDIR) "rsc_elab_[pid].il"]
write_rtlil $rtlil_path
set handle [open $rtlil_path]
set undriven {}
set module ""
set in_buffer 0
set x_input 0
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^cell \$buf } $line]} {
    set in_buffer 1
    set x_input 0
  } elseif {$in_buffer && [regexp {^connect \\A .*[0-9]+'[01xz]*x} $line]} {
    set x_input 1
  } elseif {$in_buffer && [regexp {^connect \\Y (.+)$} $line -> net]} {
    if {$x_input} {
      lappend undriven "$module $net"
    }
  } elseif {$line eq "end"} {
    set in_buffer 0
  }
}
close $handle
file delete $rtlil_path
if {[llength $undriven] > 0} {
  foreach item $undriven {
    puts "elab: FAIL undriven: $item"
  }
  error "[llength $undriven] undriven nets"
}
puts "elab: no undriven variable in $top"

# Latches
yosys proc
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
puts "elab: no latch in $top"

# Loops, drivers and initial values
check -assert -noinit -initdrv
puts "elab: no combinational loop, undriven or multiply driven net, or initial value in $top"

stat
