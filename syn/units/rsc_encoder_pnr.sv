// Encoder layout top

module rsc_encoder_pnr
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                           job_start,
    input  logic          [    SLOT_W-1:0] job_slot,
    input  slot_cfg_t                      job_slot_cfg,
    input  slot_derived_t                  job_slot_der,
    input  crc_cols_t                      job_crc_cols,
    input  trellis_t                       job_trellis_outer,
    input  trellis_t                       job_trellis_inner,
    input  logic          [    ITER_W-1:0] job_max_iter,
    input  logic          [           1:0] job_stop_mask,
    input  logic          [AXI_ADDR_W-1:0] job_out_addr,
    input  logic          [AXI_ADDR_W-1:0] job_in_addr,
    input  frame_rec_t                     job_frame,
    input  logic                           job_stop,
    output logic                           job_done,
    output status_e                        job_done_status,
    output logic          [    ITER_W-1:0] job_done_iters,
    output logic          [          31:0] job_done_corrected,
    output mem_id_e                        job_done_err_mem,
    output axi_resp_e                      job_done_err_resp,
    output logic          [AXI_ADDR_W-1:0] job_done_err_addr,

    // Interleaver and payload reads
    output logic                       rd_req_valid,
    input  logic                       rd_req_ready,
    output logic      [AXI_ADDR_W-1:0] rd_req_addr,
    output logic      [           3:0] rd_req_len,
    input  logic                       rd_data_valid,
    output logic                       rd_data_ready,
    input  logic      [AXI_DATA_W-1:0] rd_data,
    input  logic                       rd_data_last,
    input  logic                       rd_data_err,
    input  axi_resp_e                  rd_data_resp,

    // Marker and modulator stream
    input  logic [MARKER_LEN-1:0] marker,
    output logic                  m_mod_tvalid,
    input  logic                  m_mod_tready,
    output logic [           0:0] m_mod_tdata,
    output logic                  m_mod_tlast,
    output logic [           0:0] m_mod_tuser
);

  rsc_job_if job ();
  rsc_axi_rd_if rd ();

  // Job
  assign job.start = job_start;
  assign job.slot = job_slot;
  assign job.slot_cfg = job_slot_cfg;
  assign job.slot_der = job_slot_der;
  assign job.crc_cols = job_crc_cols;
  assign job.trellis_outer = job_trellis_outer;
  assign job.trellis_inner = job_trellis_inner;
  assign job.max_iter = job_max_iter;
  assign job.stop_mask = job_stop_mask;
  assign job.out_addr = job_out_addr;
  assign job.in_addr = job_in_addr;
  assign job.frame = job_frame;
  assign job.stop = job_stop;
  assign job_done = job.done;
  assign job_done_status = job.done_status;
  assign job_done_iters = job.done_iters;
  assign job_done_corrected = job.done_corrected;
  assign job_done_err_mem = job.done_err_mem;
  assign job_done_err_resp = job.done_err_resp;
  assign job_done_err_addr = job.done_err_addr;

  // Reads
  assign rd_req_valid = rd.req_valid;
  assign rd.req_ready = rd_req_ready;
  assign rd_req_addr = rd.req_addr;
  assign rd_req_len = rd.req_len;
  assign rd.data_valid = rd_data_valid;
  assign rd_data_ready = rd.data_ready;
  assign rd.data = rd_data;
  assign rd.data_last = rd_data_last;
  assign rd.data_err = rd_data_err;
  assign rd.data_resp = rd_data_resp;

  rsc_encoder u_encoder (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (job),
      .rd          (rd),
      .marker      (marker),
      .m_mod_tvalid(m_mod_tvalid),
      .m_mod_tready(m_mod_tready),
      .m_mod_tdata (m_mod_tdata),
      .m_mod_tlast (m_mod_tlast),
      .m_mod_tuser (m_mod_tuser)
  );

endmodule
