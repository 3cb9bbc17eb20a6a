dv/common/rsc_tb_util_pkg.sv
dv/common/rsc_tb_clock.sv
dv/dp/rsc_inner_sched_tb.sv
