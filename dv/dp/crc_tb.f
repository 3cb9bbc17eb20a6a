dv/dp/rsc_crc_tb.sv
