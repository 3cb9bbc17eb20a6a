# Timing model of a synthesized engine

set module $::env(MODEL_MODULE)
set out $::env(SYNTH_OUT)
set platform $::env(PLATFORM_DIR)

# Read the views and link the engine module of the engine run's netlist
source [file dirname [info script]]/macro_views.tcl
read_timing_views $platform $out
read_verilog $out/$::env(SYNTH_TOP).v
link_design $module
read_sdc [file dirname [info script]]/rsc.sdc

# Launch and capture every port at the clock edge
# The SDC's port budgets are dropped, so that the model's arcs hold the whole delay inside the
# engine and the build around it adds its own logic at the boundary.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk 0 $data_inputs
set_output_delay -clock clk 0 [all_outputs]

# Buffer as in the timing step
set_dont_use [get_lib_cells {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}]
repair_design -pre_placement
puts "repair done"

# Write the model
puts "worst setup slack inside $module [format %.3f [sta::worst_slack -max]] ns"
write_timing_model -library_name ${module}_model -cell_name $module $out/$module.lib
puts "model written to $out/$module.lib"
