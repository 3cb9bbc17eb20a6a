dv/siso/rsc_siso_tb.sv
