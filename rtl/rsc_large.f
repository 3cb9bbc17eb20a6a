rtl/rsc_pkg.sv
rtl/rsc_axi_rd_if.sv
rtl/rsc_axi_wr_if.sv
rtl/rsc_cfg_if.sv
rtl/rsc_frame_if.sv
rtl/rsc_job_ctl_if.sv
rtl/rsc_job_if.sv
rtl/rsc_llr_rd_if.sv
rtl/rsc_rx_cfg_if.sv
rtl/rsc_rx_sym_if.sv
rtl/rsc_siso_if.sv
rtl/rsc_axi_mgr.sv
rtl/rsc_crc64.sv
rtl/rsc_ram_flops.sv
rtl/rsc_ram_cell.sv
rtl/rsc_ram_macro.sv
rtl/rsc_ram.sv
rtl/rsc_dec_mem.sv
rtl/rsc_ext_mem.sv
rtl/rsc_prior_xbar.sv
rtl/rsc_qpp_gen.sv
rtl/rsc_inner_sched.sv
rtl/rsc_inner_pass.sv
rtl/rsc_iter_ctrl.sv
rtl/rsc_out_gearbox.sv
rtl/rsc_out_packer.sv
rtl/rsc_outer_gearbox.sv
rtl/rsc_outer_reader.sv
rtl/rsc_htu.sv
rtl/rsc_min_tree.sv
rtl/rsc_acs.sv
rtl/rsc_acs_radix4.sv
rtl/rsc_metric_manager.sv
rtl/rsc_output_calc.sv
rtl/rsc_rtu.sv
rtl/rsc_siso_engine.sv
rtl/rsc_map_buffer.sv
rtl/rsc_map_recursion.sv
rtl/rsc_map_llr.sv
rtl/rsc_map_engine.sv
rtl/rsc_decoder.sv
rtl/rsc_enc_reader.sv
rtl/rsc_enc_outer.sv
rtl/rsc_enc_inner.sv
rtl/rsc_encoder.sv
rtl/rsc_sync_align.sv
rtl/rsc_sync_corr.sv
rtl/rsc_sync_deskew.sv
rtl/rsc_sync_fsm.sv
rtl/rsc_sync_writer.sv
rtl/rsc_frame_sync.sv
rtl/rsc_ingress.sv
rtl/rsc_crc_derive.sv
rtl/rsc_job_engine.sv
rtl/rsc_llr_store.sv
rtl/rsc_regfile_stats.sv
rtl/rsc_slot_commit.sv
rtl/rsc_trellis_commit.sv
rtl/rsc_regfile.sv
rtl/rsc_top.sv
