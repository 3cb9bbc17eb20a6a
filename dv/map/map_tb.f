dv/common/rsc_tb_util_pkg.sv
dv/common/rsc_tb_clock.sv
dv/map/rsc_map_tb.sv
