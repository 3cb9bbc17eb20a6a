dv/rx/rsc_rx_tb.sv
