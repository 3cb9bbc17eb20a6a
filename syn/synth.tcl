# Synthesis to IHP SG13G2 standard cells

yosys -import

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set stdcell_lib $::env(PLATFORM_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set clock_period_ps 15625

# Macros are black boxes from their liberty views
foreach lib [glob $::env(PLATFORM_DIR)/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib] {
  read_liberty -lib $lib
}
read_liberty -lib $stdcell_lib

# Read and elaborate
set slang_args [list -D SYNTHESIS --ignore-assertions --top $top -f $::env(SYNTH_FILELIST)]
foreach param $::env(SYNTH_PARAMS) {
  lappend slang_args -G $param
}
read_slang {*}$slang_args
hierarchy -check -top $top

# Generic synthesis
synth -top $top -flatten

# Map flops and logic to the slow corner cells
# The flow's ABC script buffers high-fanout nets, without which the timing report before placement
# is dominated by unbuffered selects and resets.
dfflibmap -liberty $stdcell_lib -dont_use sg13g2_dfrbp_2
set constr_path $out/abc.constr
set constr [open $constr_path w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -liberty $stdcell_lib \
  -dont_use sg13g2_dfrbp_2 -constr $constr_path -D $clock_period_ps
opt_clean -purge

# Tie constants and split buses for the netlist
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
splitnets -ports
opt_clean -purge

write_verilog -noattr -noexpr $out/$top.v
tee -o $out/area.rpt stat -liberty $stdcell_lib
