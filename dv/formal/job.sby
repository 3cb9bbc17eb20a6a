[tasks]
latency2

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL rsc_pkg.sv rsc_cfg_if.sv rsc_job_ctl_if.sv rsc_llr_rd_if.sv rsc_axi_rd_if.sv rsc_axi_wr_if.sv rsc_job_if.sv rsc_crc_derive.sv rsc_job_engine.sv rsc_job_engine_fchk.sv rsc_job_engine_fh.sv --top rsc_job_engine_fh
prep -top rsc_job_engine_fh

[files]
rtl/rsc_pkg.sv
rtl/rsc_cfg_if.sv
rtl/rsc_job_ctl_if.sv
rtl/rsc_llr_rd_if.sv
rtl/rsc_axi_rd_if.sv
rtl/rsc_axi_wr_if.sv
rtl/rsc_job_if.sv
rtl/rsc_crc_derive.sv
rtl/rsc_job_engine.sv
dv/formal/rsc_job_engine_fchk.sv
dv/formal/rsc_job_engine_fh.sv
