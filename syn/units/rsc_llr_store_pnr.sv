// LLR store layout top

module rsc_llr_store_pnr
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_LARGE,
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,

    // Frames from the synchronizer
    output logic                 frame_ready,
    input  logic                 frame_wr_en,
    input  logic                 frame_wr_first,
    input  logic       [W_W-1:0] frame_wr_w,
    input  llr_t                 frame_wr_llr,
    input  logic                 frame_rec_push,
    input  frame_rec_t           frame_rec,

    // Records and reads
    output logic                               rd_rec_valid,
    output frame_rec_t                         rd_rec,
    input  logic                               rd_rec_pop,
    output logic                               rd_rec_buffer,
    input  logic       [STEPS-1:0]             rd_rd_en,
    input  logic       [STEPS-1:0][   W_W-1:0] rd_rd_offset,
    output logic       [STEPS-1:0]             rd_rd_valid,
    output llr_t       [STEPS-1:0][     S-1:0] rd_rd_llr,
    output logic       [STEPS-1:0]             rd_rd_parity_err,
    output logic       [STEPS-1:0][BANK_W-1:0] rd_rd_err_bank
);

  rsc_frame_if frame ();
  rsc_llr_rd_if #(
      .S    (S),
      .STEPS(STEPS)
  ) rd ();

  // Frames
  assign frame_ready = frame.ready;
  assign frame.wr_en = frame_wr_en;
  assign frame.wr_first = frame_wr_first;
  assign frame.wr_w = frame_wr_w;
  assign frame.wr_llr = frame_wr_llr;
  assign frame.rec_push = frame_rec_push;
  assign frame.rec = frame_rec;

  // Records and reads
  assign rd_rec_valid = rd.rec_valid;
  assign rd_rec = rd.rec;
  assign rd.rec_pop = rd_rec_pop;
  assign rd_rec_buffer = rd.rec_buffer;
  assign rd.rd_en = rd_rd_en;
  assign rd.rd_offset = rd_rd_offset;
  assign rd_rd_valid = rd.rd_valid;
  assign rd_rd_llr = rd.rd_llr;
  assign rd_rd_parity_err = rd.rd_parity_err;
  assign rd_rd_err_bank = rd.rd_err_bank;

  rsc_llr_store #(
      .S    (S),
      .STEPS(STEPS)
  ) u_llr_store (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .rd   (rd)
  );

endmodule
