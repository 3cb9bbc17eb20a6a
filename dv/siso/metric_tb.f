dv/siso/rsc_metric_tb.sv
