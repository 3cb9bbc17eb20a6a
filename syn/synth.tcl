# Synthesis to IHP SG13G2 standard cells

yosys -import

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set stdcell_lib $::env(PLATFORM_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set clock_period_ps 15625

source [file dirname [info script]]/macro_views.tcl
set macro_libs [macro_views lib slow_1p08V_125C]

# Read the cell and macro views as black boxes
proc read_cell_views {} {
  foreach lib $::macro_libs {
    read_liberty -lib $lib
  }
  read_liberty -lib $::stdcell_lib
}
read_cell_views

# Read and elaborate with one module per instance
set slang_args [list -D SYNTHESIS --ignore-assertions --keep-hierarchy --top $top \
  -f $::env(SYNTH_FILELIST)]
foreach param $::env(SYNTH_PARAMS) {
  lappend slang_args -G $param
}
read_slang {*}$slang_args
hierarchy -check -top $top

# Merge identical instance modules and read them back
# Hierarchy is kept so that the report can give each unit its own figure, and so that the eight
# engines of the large build are synthesized once.
write_rtlil $out/elab.il
exec python3 [file dirname [info script]]/merge_modules.py $out/elab.il $out/merged.il >@ stdout
design -reset
read_cell_views
read_rtlil $out/merged.il

# Leave the engines of a split build as black boxes, timed from their own runs' models
foreach module [expr {[info exists ::env(SYNTH_BLACKBOX)] ? $::env(SYNTH_BLACKBOX) : ""}] {
  select -assert-mod-count 1 $module
  blackbox $module
  log "black box $module"
}
hierarchy -check -top $top

# Generic synthesis
synth -top $top

# Map flops and logic to the slow corner cells
# The flow's ABC script is used without its closing buffer and sizing steps. Those size against a
# wire-load guess, blow up the cell count of the wide units and cannot see a net that crosses a
# module boundary. The timing script buffers the netlist instead.
dfflibmap -liberty $stdcell_lib -dont_use sg13g2_dfrbp_2
set abc_script_path $out/abc_map.script
set speed_script [open $::env(FLOW_HOME)/scripts/abc_speed.script]
set abc_script [open $abc_script_path w]
set mapped 0
while {[gets $speed_script line] >= 0} {
  if {[string match buffer* $line]} {
    break
  }
  if {$line eq "&put"} {
    set mapped 1
  }
  puts $abc_script $line
}
close $speed_script
close $abc_script
if {!$mapped} {
  error "abc_speed.script has no &put step"
}
abc -script $abc_script_path -liberty $stdcell_lib -dont_use sg13g2_dfrbp_2 -D $clock_period_ps
opt_clean -purge

# Tie constants and split buses for the netlist
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
splitnets -ports $top
opt_clean -purge

write_verilog -noattr -noexpr $out/$top.v
# Statistics per module, macros included
set stat_libs [list -liberty $stdcell_lib]
foreach lib $macro_libs {
  lappend stat_libs -liberty $lib
}
tee -o $out/area.rpt stat {*}$stat_libs -top $top
tee -q -o $out/area.json stat -json -hierarchy {*}$stat_libs -top $top
