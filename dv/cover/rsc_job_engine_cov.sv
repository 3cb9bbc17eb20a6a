// Job engine cover points

module rsc_job_engine_cov
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [ 3:0] sq_log2_size,
    input logic    [15:0] sq_tail,
    input logic    [15:0] sq_head,
    input logic    [ 3:0] cq_log2_size,
    input logic    [15:0] cq_head,
    input logic    [15:0] cq_tail,
    input logic           abort_req,
    input logic           cpl_event,
    input status_e        cpl_status,
    input logic           rec_valid,
    input logic           desc_req_valid,
    input logic           desc_req_ready,
    input logic           desc_data_valid,
    input logic           desc_data_ready,
    input logic           desc_data_last,
    input logic           cpl_req_valid,
    input logic           cpl_req_ready,
    input logic           cpl_rsp_valid,
    input logic           dec_start,
    input logic           enc_start,
    input logic           crc_check,
    input logic           crc_start,
    input logic           crc_last_step
);

  logic [15:0] sq_mask;
  logic [15:0] cq_mask;
  logic [15:0] sq_head_q;
  logic [15:0] cq_tail_q;
  logic        fetching;
  logic        held;
  logic        writing;
  logic        deriving;
  logic        rec_valid_q;
  logic        abandoned;

  assign sq_mask = 16'((32'(1) << sq_log2_size) - 1);
  assign cq_mask = 16'((32'(1) << cq_log2_size) - 1);

  // Track ring indices and job phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_head_q   <= '0;
      cq_tail_q   <= '0;
      fetching    <= 1'b0;
      held        <= 1'b0;
      writing     <= 1'b0;
      deriving    <= 1'b0;
      rec_valid_q <= 1'b0;
      abandoned   <= 1'b0;
    end else begin
      sq_head_q <= sq_head;
      cq_tail_q <= cq_tail;
      if (desc_req_valid && desc_req_ready) fetching <= 1'b1;
      else if (desc_data_valid && desc_data_ready && desc_data_last) fetching <= 1'b0;
      if (desc_data_valid && desc_data_ready && desc_data_last) held <= 1'b1;
      else if (dec_start || enc_start || cpl_req_valid) held <= 1'b0;
      if (cpl_req_valid && cpl_req_ready) writing <= 1'b1;
      else if (cpl_rsp_valid) writing <= 1'b0;
      if (crc_check) deriving <= crc_start;
      else if (crc_last_step) deriving <= 1'b0;
      rec_valid_q <= rec_valid;
      if (crc_check) abandoned <= 1'b0;
      else if (cpl_req_valid && deriving) abandoned <= 1'b1;
    end
  end

  // Completion status
  c_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_event && cpl_status == ST_OK);
  c_status_crc_fail :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_event && cpl_status == ST_CRC_FAIL);
  c_status_sync_lost :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_event && cpl_status == ST_SYNC_LOST);
  c_status_parity :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_event && cpl_status == ST_PARITY);
  c_status_bus_err :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_event && cpl_status == ST_BUS_ERR);
  c_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_event && cpl_status == ST_ABORTED);
  c_status_desc_err :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_event && cpl_status == ST_DESC_ERR);

  // Rings
  c_sq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      sq_head != sq_head_q && (sq_head & sq_mask) == '0);
  c_cq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      cq_tail != cq_tail_q && (cq_tail & cq_mask) == '0);
  c_cq_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      ((cq_tail + 16'(1)) & cq_mask) == (cq_head & cq_mask) &&
      (sq_tail & sq_mask) != (sq_head & sq_mask));

  // Abort in the job engine's own phases
  c_abort_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) abort_req && fetching);
  c_abort_wait_frame :
  cover property (@(posedge clk) disable iff (!rst_n) abort_req && held && !rec_valid);
  c_abort_cpl_write :
  cover property (@(posedge clk) disable iff (!rst_n) abort_req && writing);

  // CRC derivation in the job start
  c_abort_derive :
  cover property (@(posedge clk) disable iff (!rst_n) abort_req && deriving);
  c_frame_during_derive :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_valid_q && deriving);
  c_check_after_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n) crc_check && abandoned);

endmodule

bind rsc_job_engine rsc_job_engine_cov u_rsc_job_engine_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .sq_log2_size   (ctl.sq_log2_size),
    .sq_tail        (ctl.sq_tail),
    .sq_head        (ctl.sq_head),
    .cq_log2_size   (ctl.cq_log2_size),
    .cq_head        (ctl.cq_head),
    .cq_tail        (ctl.cq_tail),
    .abort_req      (ctl.abort_req),
    .cpl_event      (ctl.cpl_event),
    .cpl_status     (ctl.cpl_status),
    .rec_valid      (frames.rec_valid),
    .desc_req_valid (desc_rd.req_valid),
    .desc_req_ready (desc_rd.req_ready),
    .desc_data_valid(desc_rd.data_valid),
    .desc_data_ready(desc_rd.data_ready),
    .desc_data_last (desc_rd.data_last),
    .cpl_req_valid  (cpl_wr.req_valid),
    .cpl_req_ready  (cpl_wr.req_ready),
    .cpl_rsp_valid  (cpl_wr.rsp_valid),
    .dec_start      (dec.start),
    .enc_start      (enc.start),
    .crc_check      (crc_check),
    .crc_start      (crc_start),
    .crc_last_step  (crc_last_step)
);
