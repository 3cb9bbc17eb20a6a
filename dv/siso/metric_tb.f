dv/siso/rsc_metric_radix4_chk.sv
dv/siso/rsc_metric_tb.sv
