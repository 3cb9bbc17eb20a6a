dv/dp/rsc_dp_tb.sv
