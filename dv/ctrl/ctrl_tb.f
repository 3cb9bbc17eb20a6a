dv/common/rsc_tb_util_pkg.sv
dv/common/rsc_tb_mgr_mem.sv
dv/tb/rsc_tb_axi_mem.sv
dv/ctrl/rsc_ctrl_stub_unit.sv
dv/ctrl/rsc_ctrl_tb.sv
