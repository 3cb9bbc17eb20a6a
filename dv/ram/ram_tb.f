dv/ram/rsc_ram_env.sv
dv/ram/rsc_ram_dual_env.sv
dv/ram/rsc_ext_mem_env.sv
dv/ram/rsc_sram_2p_env.sv
dv/ram/rsc_ram_tb.sv
