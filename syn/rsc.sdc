# roller-sccc timing constraints

set clk_period 15.625
set clk_port [get_ports clk]
set io_max 4.0
set io_min 0.5

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 0.25 [get_clocks clk]

# Inputs and outputs against the same clock
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]
