# Timing of the synthesized netlist at the slow corner

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

read_liberty $::env(PLATFORM_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $::env(PLATFORM_DIR)/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc [file dirname [info script]]/rsc.sdc

# Reset the timing of rst_n only after placement
# The reset net is one unbuffered fanout of every control flop until the flow buffers it, so its
# synthesis-time delay means nothing. The flow times it after placement with the same SDC.
set_false_path -from [get_ports rst_n]

puts "worst setup slack [format %.3f [sta::worst_slack -max]] ns"
puts "worst hold slack [format %.3f [sta::worst_slack -min]] ns"
report_tns
report_checks -path_delay max -group_path_count 10 -fields {slew cap fanout} -digits 3
report_checks -path_delay min -group_path_count 3 -digits 3
