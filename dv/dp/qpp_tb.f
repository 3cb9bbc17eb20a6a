dv/dp/rsc_qpp_tb.sv
