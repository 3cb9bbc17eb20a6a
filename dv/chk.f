rtl/rsc_ram_chk.sv
dv/ctrl/rsc_axi_mgr_chk.sv
dv/ctrl/rsc_job_engine_chk.sv
dv/dp/rsc_decoder_chk.sv
dv/dp/rsc_ext_mem_chk.sv
dv/dp/rsc_out_gearbox_chk.sv
dv/dp/rsc_outer_gearbox_chk.sv
dv/dp/rsc_qpp_gen_chk.sv
dv/dp/rsc_inner_pass_chk.sv
dv/regfile/rsc_regfile_chk.sv
dv/rx/rsc_frame_sync_chk.sv
dv/rx/rsc_ingress_chk.sv
dv/rx/rsc_llr_store_chk.sv
dv/siso/rsc_metric_manager_chk.sv
dv/siso/rsc_metric_radix4_chk.sv
dv/siso/rsc_siso_chk.sv
dv/map/rsc_map_engine_chk.sv
dv/map/rsc_map_llr_chk.sv
dv/enc/rsc_encoder_chk.sv
dv/formal/rsc_qpp_gen_fchk.sv
dv/formal/rsc_metric_manager_fchk.sv
dv/formal/rsc_acs_radix4_spec.sv
dv/formal/rsc_metric_steps_fchk.sv
dv/formal/rsc_job_engine_fchk.sv
dv/formal/rsc_map_recursion_fchk.sv
dv/cover/rsc_axi_mgr_cov.sv
dv/cover/rsc_decoder_cov.sv
dv/cover/rsc_encoder_cov.sv
dv/cover/rsc_ext_mem_cov.sv
dv/cover/rsc_inner_sched_cov.sv
dv/cover/rsc_iter_ctrl_cov.sv
dv/cover/rsc_job_engine_cov.sv
dv/cover/rsc_map_engine_cov.sv
dv/cover/rsc_map_llr_cov.sv
dv/cover/rsc_llr_store_cov.sv
dv/cover/rsc_metric_manager_cov.sv
dv/cover/rsc_outer_gearbox_cov.sv
dv/cover/rsc_outer_reader_cov.sv
dv/cover/rsc_siso_engine_cov.sv
dv/cover/rsc_sync_fsm_cov.sv
dv/cover/rsc_sync_writer_cov.sv
