dv/common/rsc_tb_util_pkg.sv
dv/common/rsc_tb_clock.sv
dv/common/rsc_tb_mgr_mem.sv
dv/tb/rsc_tb_axi_mem.sv
dv/tb/rsc_tb_mod_sink.sv
dv/enc/rsc_enc_tb.sv
