dv/tb/rsc_tb_axi_mem.sv
dv/ctrl/rsc_ctrl_stub_unit.sv
dv/ctrl/rsc_ctrl_tb.sv
