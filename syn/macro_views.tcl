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
