dv/tb/rsc_tb_axi_mem.sv
dv/tb/rsc_tb_mod_sink.sv
dv/enc/rsc_enc_tb.sv
