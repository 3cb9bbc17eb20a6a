// Iteration controller and decoder memories layout top

module rsc_iter_ctrl_pnr
  import rsc_pkg::*;
#(
    // Small build, whose decision memory is in macros, not in flops past the layout limit
    parameter  int unsigned S          = S_SMALL,
    // Dual-port extrinsic banks at two steps a clock
    parameter  int unsigned STEPS      = 1,
    localparam int unsigned SHIFT_W    = 5,
    localparam int unsigned LANE_W     = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned W_MAX      = N_MAX / S,
    localparam int unsigned EXT_DEPTH  = (W_MAX + 1) / 2,
    localparam int unsigned DEC_DEPTH  = (W_MAX + DEC_WORD_W - 1) / DEC_WORD_W,
    localparam int unsigned DEC_ADDR_W = (DEC_DEPTH > 1) ? $clog2(DEC_DEPTH) : 1,
    localparam int unsigned WORD_W     = EXT_OFF_W - 1
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                      job_start,
    input  logic                      job_stop,
    input  logic     [    ITER_W-1:0] max_iter,
    input  logic     [           1:0] stop_mask,
    input  crc_len_e                  crc_len,
    input  logic     [       W_W-1:0] w,
    output logic                      job_done,
    output status_e                   job_status,
    output logic     [    ITER_W-1:0] job_iters,
    output logic     [          31:0] job_corrected,
    output mem_id_e                   job_err_mem,
    output logic     [AXI_ADDR_W-1:0] job_err_addr,

    // Segment starts of the warm-up reaches
    output logic signed [SHIFT_W-1:0] inner_shift,
    output logic        [    W_W-1:0] inner_offset,
    output logic signed [SHIFT_W-1:0] outer_shift,
    output logic        [    W_W-1:0] outer_offset,

    // Halves
    output siso_mode_e                 mode,
    output logic       [HALF_ID_W-1:0] half_id,
    output logic                       first_iter,
    output logic                       inner_start,
    output logic                       outer_start,
    output logic                       kill,
    output logic                       feed_stop,
    input  logic                       engines_quiet,
    input  logic                       inner_done,
    input  logic       [      N_W-1:0] inner_corrected,
    input  logic       [        S-1:0] outer_lane_done,
    output logic                       dec_buffer,

    // Packer passes
    output logic pass_start,
    output logic pass_compare,
    input  logic pass_busy,
    input  logic pass_done,
    input  logic pass_crc,
    input  logic pass_changed,
    input  logic pass_bus_err,

    // Parity errors from every reader
    input logic                     parity_err,
    input mem_id_e                  parity_mem,
    input logic    [AXI_ADDR_W-1:0] parity_addr,

    // Outer to inner extrinsic array
    input  logic [STEPS-1:0][S-1:0]                 o2i_req,
    input  logic [STEPS-1:0][S-1:0]                 o2i_we,
    input  logic [STEPS-1:0][S-1:0][    WORD_W-1:0] o2i_addr,
    input  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_wdata,
    input  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_wmask,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_rdata,
    output logic [STEPS-1:0][S-1:0][           1:0] o2i_parity_err,

    // Inner to outer extrinsic array
    input  logic [STEPS-1:0][S-1:0]                 i2o_req,
    input  logic [STEPS-1:0][S-1:0]                 i2o_we,
    input  logic [STEPS-1:0][S-1:0][    WORD_W-1:0] i2o_addr,
    input  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wdata,
    input  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wmask,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_rdata,
    output logic [STEPS-1:0][S-1:0][           1:0] i2o_parity_err,

    // Decision memory
    input  logic [         S-1:0]                 dec_wr_req,
    input  logic [         S-1:0][DEC_ADDR_W-1:0] dec_wr_addr,
    input  logic [         S-1:0][DEC_WORD_W-1:0] dec_wr_data,
    input  logic                                  dec_rd_req,
    input  logic                                  dec_rd_both,
    input  logic                                  dec_rd_buffer,
    input  logic [    LANE_W-1:0]                 dec_rd_bank,
    input  logic [DEC_ADDR_W-1:0]                 dec_rd_addr,
    output logic [DEC_WORD_W-1:0]                 dec_rd_data,
    output logic [DEC_WORD_W-1:0]                 dec_rd_data_other,
    output logic                                  dec_rd_parity_err,
    output logic                                  dec_rd_parity_err_other
);

  rsc_iter_ctrl #(
      .S(S)
  ) u_iter_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .job_stop       (job_stop),
      .max_iter       (max_iter),
      .stop_mask      (stop_mask),
      .crc_len        (crc_len),
      .w              (w),
      .job_done       (job_done),
      .job_status     (job_status),
      .job_iters      (job_iters),
      .job_corrected  (job_corrected),
      .job_err_mem    (job_err_mem),
      .job_err_addr   (job_err_addr),
      .inner_shift    (inner_shift),
      .inner_offset   (inner_offset),
      .outer_shift    (outer_shift),
      .outer_offset   (outer_offset),
      .mode           (mode),
      .half_id        (half_id),
      .first_iter     (first_iter),
      .inner_start    (inner_start),
      .outer_start    (outer_start),
      .kill           (kill),
      .feed_stop      (feed_stop),
      .engines_quiet  (engines_quiet),
      .inner_done     (inner_done),
      .inner_corrected(inner_corrected),
      .outer_lane_done(outer_lane_done),
      .dec_buffer     (dec_buffer),
      .pass_start     (pass_start),
      .pass_compare   (pass_compare),
      .pass_busy      (pass_busy),
      .pass_done      (pass_done),
      .pass_crc       (pass_crc),
      .pass_changed   (pass_changed),
      .pass_bus_err   (pass_bus_err),
      .parity_err     (parity_err),
      .parity_mem     (parity_mem),
      .parity_addr    (parity_addr)
  );

  // Extrinsic arrays

  rsc_ext_mem #(
      .S    (S),
      .DEPTH(EXT_DEPTH),
      .STEPS(STEPS)
  ) u_e_o2i (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (o2i_req),
      .we        (o2i_we),
      .addr      (o2i_addr),
      .wdata     (o2i_wdata),
      .wmask     (o2i_wmask),
      .rdata     (o2i_rdata),
      .parity_err(o2i_parity_err)
  );

  rsc_ext_mem #(
      .S    (S),
      .DEPTH(EXT_DEPTH),
      .STEPS(STEPS)
  ) u_e_i2o (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (i2o_req),
      .we        (i2o_we),
      .addr      (i2o_addr),
      .wdata     (i2o_wdata),
      .wmask     (i2o_wmask),
      .rdata     (i2o_rdata),
      .parity_err(i2o_parity_err)
  );

  // Decision memory
  rsc_dec_mem #(
      .S    (S),
      .DEPTH(DEC_DEPTH)
  ) u_dec_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_buffer          (dec_buffer),
      .wr_req             (dec_wr_req),
      .wr_addr            (dec_wr_addr),
      .wr_data            (dec_wr_data),
      .rd_req             (dec_rd_req),
      .rd_both            (dec_rd_both),
      .rd_buffer          (dec_rd_buffer),
      .rd_bank            (dec_rd_bank),
      .rd_addr            (dec_rd_addr),
      .rd_data            (dec_rd_data),
      .rd_data_other      (dec_rd_data_other),
      .rd_parity_err      (dec_rd_parity_err),
      .rd_parity_err_other(dec_rd_parity_err_other)
  );

endmodule
