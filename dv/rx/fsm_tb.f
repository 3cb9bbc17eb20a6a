dv/common/rsc_tb_clock.sv
dv/rx/rsc_sync_fsm_tb.sv
