dv/dp/rsc_outer_tb.sv
