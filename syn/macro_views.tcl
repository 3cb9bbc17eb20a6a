# SRAM macro views

# List the views of every macro at one corner
# The single-port macros have views in the platform. The dual-port macro has none there, so its
# views come from the PDK, as in syn/config.mk.
proc macro_views {kind {corner ""}} {
  set suffix [expr {$kind eq "lib" ? "_$corner.lib" : ".lef"}]
  set files [glob $::env(PLATFORM_DIR)/$kind/RM_IHPSG13_1P_*$suffix]
  foreach macro $::env(DUAL_PORT_MACROS) {
    set file $::env(DUAL_PORT_DIR)/$kind/$macro$suffix
    if {![file exists $file]} {
      error "no $kind view of $macro at $file"
    }
    lappend files $file
  }
  return $files
}

# Read the LEF and slow corner liberty views of the cells and macros into OpenROAD
# The platform's macro liberty files give max_capacitance in farads under a pF unit, which the
# resizer rejects as zero. Copies with the value in pF are read instead, as in the flow config.
# The PDK's dual-port views give it in pF and are read as they are.
proc read_timing_views {platform out} {
  read_lef $platform/lef/sg13g2_tech.lef
  read_lef $platform/lef/sg13g2_stdcell.lef
  foreach lef [macro_views lef] {
    read_lef $lef
  }
  read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
  file mkdir $out/sram_lib
  foreach lib [macro_views lib slow_1p08V_125C] {
    set handle [open $lib]
    set text [read $handle]
    close $handle
    if {[regsub -all {max_capacitance\s*:\s*"6.4e-14"} $text {max_capacitance : 0.064} text] == 0} {
      if {![regexp {max_capacitance\s*:\s*0.064\s*;} $text]} {
        error "no max_capacitance of 6.4e-14 or 0.064 in $lib"
      }
      read_liberty $lib
      continue
    }
    set copy $out/sram_lib/[file tail $lib]
    set handle [open $copy w]
    puts -nonewline $handle $text
    close $handle
    read_liberty $copy
  }
}
