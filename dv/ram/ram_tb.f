dv/ram/rsc_ram_env.sv
dv/ram/rsc_ram_tb.sv
