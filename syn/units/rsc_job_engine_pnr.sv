// Job engine layout top

module rsc_job_engine_pnr
  import rsc_pkg::*;
#(
    localparam int unsigned RING_IDX_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Slot configuration
    input  logic                       cfg_enable,
    output logic          [SLOT_W-1:0] cfg_sel_slot,
    input  logic                       cfg_slot_committed,
    input  slot_cfg_t                  cfg_slot_cfg,
    input  slot_derived_t              cfg_slot_der,
    input  trellis_t                   cfg_trellis_outer,
    input  trellis_t                   cfg_trellis_inner,
    output logic                       cfg_job_active,

    // CRC matrix, one register shared by the decoder and the encoder
    output crc_cols_t job_crc_cols,

    // Rings and error log
    input  logic    [AXI_ADDR_W-1:0] ctl_sq_base,
    input  logic    [           3:0] ctl_sq_log2_size,
    input  logic    [RING_IDX_W-1:0] ctl_sq_tail,
    output logic    [RING_IDX_W-1:0] ctl_sq_head,
    input  logic    [AXI_ADDR_W-1:0] ctl_cq_base,
    input  logic    [           3:0] ctl_cq_log2_size,
    input  logic    [RING_IDX_W-1:0] ctl_cq_head,
    output logic    [RING_IDX_W-1:0] ctl_cq_tail,
    input  logic                     ctl_abort_req,
    input  logic    [RING_IDX_W-1:0] ctl_abort_index,
    input  logic                     ctl_halt_clear,
    output logic                     ctl_halted,
    output logic                     ctl_cpl_event,
    output status_e                  ctl_cpl_status,
    output logic    [    ITER_W-1:0] ctl_cpl_iters,
    output logic                     ctl_cpl_okay_handshake,
    output logic                     ctl_err_valid,
    output logic    [           3:0] ctl_err_source,
    output logic    [           7:0] ctl_err_code,
    output logic    [RING_IDX_W-1:0] ctl_err_sq_index,
    output logic    [          31:0] ctl_err_tag,
    output logic    [AXI_ADDR_W-1:0] ctl_err_addr,

    // Frame records
    input  logic       frames_rec_valid,
    input  frame_rec_t frames_rec,
    output logic       frames_rec_pop,

    // Descriptor reads
    output logic                       desc_rd_req_valid,
    input  logic                       desc_rd_req_ready,
    output logic      [AXI_ADDR_W-1:0] desc_rd_req_addr,
    output logic      [           3:0] desc_rd_req_len,
    input  logic                       desc_rd_data_valid,
    output logic                       desc_rd_data_ready,
    input  logic      [AXI_DATA_W-1:0] desc_rd_data,
    input  logic                       desc_rd_data_last,
    input  logic                       desc_rd_data_err,
    input  axi_resp_e                  desc_rd_data_resp,

    // Completion writes
    output logic                       cpl_wr_req_valid,
    input  logic                       cpl_wr_req_ready,
    output logic      [AXI_ADDR_W-1:0] cpl_wr_req_addr,
    output logic      [           3:0] cpl_wr_req_len,
    output logic                       cpl_wr_data_valid,
    input  logic                       cpl_wr_data_ready,
    output logic      [AXI_DATA_W-1:0] cpl_wr_data,
    output logic      [AXI_STRB_W-1:0] cpl_wr_data_strb,
    output logic                       cpl_wr_data_last,
    input  logic                       cpl_wr_rsp_valid,
    input  logic                       cpl_wr_rsp_err,
    input  axi_resp_e                  cpl_wr_rsp_resp,
    input  logic                       cpl_wr_rsp_okay_handshake,

    // Decoder job
    output logic                           dec_start,
    output logic          [    SLOT_W-1:0] dec_slot,
    output slot_cfg_t                      dec_slot_cfg,
    output slot_derived_t                  dec_slot_der,
    output trellis_t                       dec_trellis_outer,
    output trellis_t                       dec_trellis_inner,
    output logic          [    ITER_W-1:0] dec_max_iter,
    output logic          [           1:0] dec_stop_mask,
    output logic          [AXI_ADDR_W-1:0] dec_out_addr,
    output logic          [AXI_ADDR_W-1:0] dec_in_addr,
    output frame_rec_t                     dec_frame,
    output logic                           dec_stop,
    input  logic                           dec_done,
    input  status_e                        dec_done_status,
    input  logic          [    ITER_W-1:0] dec_done_iters,
    input  logic          [          31:0] dec_done_corrected,
    input  mem_id_e                        dec_done_err_mem,
    input  axi_resp_e                      dec_done_err_resp,
    input  logic          [AXI_ADDR_W-1:0] dec_done_err_addr,

    // Encoder job
    output logic                           enc_start,
    output logic          [    SLOT_W-1:0] enc_slot,
    output slot_cfg_t                      enc_slot_cfg,
    output slot_derived_t                  enc_slot_der,
    output trellis_t                       enc_trellis_outer,
    output trellis_t                       enc_trellis_inner,
    output logic          [    ITER_W-1:0] enc_max_iter,
    output logic          [           1:0] enc_stop_mask,
    output logic          [AXI_ADDR_W-1:0] enc_out_addr,
    output logic          [AXI_ADDR_W-1:0] enc_in_addr,
    output frame_rec_t                     enc_frame,
    output logic                           enc_stop,
    input  logic                           enc_done,
    input  status_e                        enc_done_status,
    input  logic          [    ITER_W-1:0] enc_done_iters,
    input  logic          [          31:0] enc_done_corrected,
    input  mem_id_e                        enc_done_err_mem,
    input  axi_resp_e                      enc_done_err_resp,
    input  logic          [AXI_ADDR_W-1:0] enc_done_err_addr
);

  rsc_cfg_if cfg ();
  rsc_job_ctl_if ctl ();
  rsc_llr_rd_if frames ();
  rsc_axi_rd_if desc_rd ();
  rsc_axi_wr_if cpl_wr ();
  rsc_job_if dec ();
  rsc_job_if enc ();

  // Slot configuration
  assign cfg.enable = cfg_enable;
  assign cfg_sel_slot = cfg.sel_slot;
  assign cfg.slot_committed = cfg_slot_committed;
  assign cfg.slot_cfg = cfg_slot_cfg;
  assign cfg.slot_der = cfg_slot_der;
  assign cfg.trellis_outer = cfg_trellis_outer;
  assign cfg.trellis_inner = cfg_trellis_inner;
  assign cfg_job_active = cfg.job_active;

  // Rings and error log
  assign ctl.sq_base = ctl_sq_base;
  assign ctl.sq_log2_size = ctl_sq_log2_size;
  assign ctl.sq_tail = ctl_sq_tail;
  assign ctl_sq_head = ctl.sq_head;
  assign ctl.cq_base = ctl_cq_base;
  assign ctl.cq_log2_size = ctl_cq_log2_size;
  assign ctl.cq_head = ctl_cq_head;
  assign ctl_cq_tail = ctl.cq_tail;
  assign ctl.abort_req = ctl_abort_req;
  assign ctl.abort_index = ctl_abort_index;
  assign ctl.halt_clear = ctl_halt_clear;
  assign ctl_halted = ctl.halted;
  assign ctl_cpl_event = ctl.cpl_event;
  assign ctl_cpl_status = ctl.cpl_status;
  assign ctl_cpl_iters = ctl.cpl_iters;
  assign ctl_cpl_okay_handshake = ctl.cpl_okay_handshake;
  assign ctl_err_valid = ctl.err_valid;
  assign ctl_err_source = ctl.err_source;
  assign ctl_err_code = ctl.err_code;
  assign ctl_err_sq_index = ctl.err_sq_index;
  assign ctl_err_tag = ctl.err_tag;
  assign ctl_err_addr = ctl.err_addr;

  // Frame records
  assign frames.rec_valid = frames_rec_valid;
  assign frames.rec = frames_rec;
  assign frames_rec_pop = frames.rec_pop;

  // Descriptor reads
  assign desc_rd_req_valid = desc_rd.req_valid;
  assign desc_rd.req_ready = desc_rd_req_ready;
  assign desc_rd_req_addr = desc_rd.req_addr;
  assign desc_rd_req_len = desc_rd.req_len;
  assign desc_rd.data_valid = desc_rd_data_valid;
  assign desc_rd_data_ready = desc_rd.data_ready;
  assign desc_rd.data = desc_rd_data;
  assign desc_rd.data_last = desc_rd_data_last;
  assign desc_rd.data_err = desc_rd_data_err;
  assign desc_rd.data_resp = desc_rd_data_resp;

  // Completion writes
  assign cpl_wr_req_valid = cpl_wr.req_valid;
  assign cpl_wr.req_ready = cpl_wr_req_ready;
  assign cpl_wr_req_addr = cpl_wr.req_addr;
  assign cpl_wr_req_len = cpl_wr.req_len;
  assign cpl_wr_data_valid = cpl_wr.data_valid;
  assign cpl_wr.data_ready = cpl_wr_data_ready;
  assign cpl_wr_data = cpl_wr.data;
  assign cpl_wr_data_strb = cpl_wr.data_strb;
  assign cpl_wr_data_last = cpl_wr.data_last;
  assign cpl_wr.rsp_valid = cpl_wr_rsp_valid;
  assign cpl_wr.rsp_err = cpl_wr_rsp_err;
  assign cpl_wr.rsp_resp = cpl_wr_rsp_resp;
  assign cpl_wr.rsp_okay_handshake = cpl_wr_rsp_okay_handshake;

  // Decoder job, the encoder's matrix is the same register
  assign job_crc_cols = dec.crc_cols;
  assign dec_start = dec.start;
  assign dec_slot = dec.slot;
  assign dec_slot_cfg = dec.slot_cfg;
  assign dec_slot_der = dec.slot_der;
  assign dec_trellis_outer = dec.trellis_outer;
  assign dec_trellis_inner = dec.trellis_inner;
  assign dec_max_iter = dec.max_iter;
  assign dec_stop_mask = dec.stop_mask;
  assign dec_out_addr = dec.out_addr;
  assign dec_in_addr = dec.in_addr;
  assign dec_frame = dec.frame;
  assign dec_stop = dec.stop;
  assign dec.done = dec_done;
  assign dec.done_status = dec_done_status;
  assign dec.done_iters = dec_done_iters;
  assign dec.done_corrected = dec_done_corrected;
  assign dec.done_err_mem = dec_done_err_mem;
  assign dec.done_err_resp = dec_done_err_resp;
  assign dec.done_err_addr = dec_done_err_addr;

  // Encoder job
  assign enc_start = enc.start;
  assign enc_slot = enc.slot;
  assign enc_slot_cfg = enc.slot_cfg;
  assign enc_slot_der = enc.slot_der;
  assign enc_trellis_outer = enc.trellis_outer;
  assign enc_trellis_inner = enc.trellis_inner;
  assign enc_max_iter = enc.max_iter;
  assign enc_stop_mask = enc.stop_mask;
  assign enc_out_addr = enc.out_addr;
  assign enc_in_addr = enc.in_addr;
  assign enc_frame = enc.frame;
  assign enc_stop = enc.stop;
  assign enc.done = enc_done;
  assign enc.done_status = enc_done_status;
  assign enc.done_iters = enc_done_iters;
  assign enc.done_corrected = enc_done_corrected;
  assign enc.done_err_mem = enc_done_err_mem;
  assign enc.done_err_resp = enc_done_err_resp;
  assign enc.done_err_addr = enc_done_err_addr;

  rsc_job_engine u_job_engine (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .ctl    (ctl),
      .frames (frames),
      .desc_rd(desc_rd),
      .cpl_wr (cpl_wr),
      .dec    (dec),
      .enc    (enc)
  );

endmodule
