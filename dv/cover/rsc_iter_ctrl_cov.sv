// Iteration controller cover points

module rsc_iter_ctrl_cov
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  job_start,
    input logic                  job_stop,
    input logic     [ITER_W-1:0] max_iter,
    input logic     [       1:0] stop_mask,
    input crc_len_e              crc_len,
    input logic                  job_done,
    input status_e               job_status,
    input logic     [ITER_W-1:0] job_iters,
    input logic                  inner_start,
    input logic                  inner_done,
    input logic                  outer_start,
    input logic     [     S-1:0] outer_lane_done,
    input logic                  pass_start,
    input logic                  pass_done,
    input logic                  pass_crc,
    input logic                  pass_changed
);

  logic         in_inner;
  logic         in_outer;
  logic         in_pass;
  logic [S-1:0] lanes_done;
  logic         stop_q;
  logic         stopped;
  logic         last_crc;
  logic         last_changed;
  logic         stop_rise;
  logic         ended;
  logic         crc_stop;
  logic         stable_stop;

  assign stop_rise = job_stop && !stop_q;

  // Track the halves, the packer pass and the last pass result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_inner     <= 1'b0;
      in_outer     <= 1'b0;
      in_pass      <= 1'b0;
      lanes_done   <= '0;
      stop_q       <= 1'b0;
      stopped      <= 1'b0;
      last_crc     <= 1'b0;
      last_changed <= 1'b1;
    end else begin
      stop_q <= job_stop;
      if (inner_start) in_inner <= 1'b1;
      else if (inner_done || job_done) in_inner <= 1'b0;
      if (outer_start) begin
        in_outer   <= 1'b1;
        lanes_done <= '0;
      end else if (in_outer) begin
        lanes_done <= lanes_done | outer_lane_done;
        if (&(lanes_done | outer_lane_done) || job_done) in_outer <= 1'b0;
      end
      if (pass_start) in_pass <= 1'b1;
      else if (pass_done || job_done) in_pass <= 1'b0;
      if (job_start) begin
        stopped      <= 1'b0;
        last_crc     <= 1'b0;
        last_changed <= 1'b1;
      end else if (stop_rise) begin
        stopped <= 1'b1;
      end
      if (pass_done) begin
        last_crc     <= pass_crc;
        last_changed <= pass_changed;
      end
    end
  end

  // Stop cause of a job that ran to its own end
  assign ended = job_done && !stopped && (job_status == ST_OK || job_status == ST_CRC_FAIL);
  assign crc_stop = stop_mask[STOP_CRC] && crc_len != CRC_NONE && last_crc;
  assign stable_stop = stop_mask[STOP_STABLE] && !last_changed && job_iters > ITER_W'(1);

  // Every stop cause
  c_stop_crc :
  cover property (@(posedge clk) disable iff (!rst_n) ended && crc_stop);
  c_stop_stable :
  cover property (@(posedge clk) disable iff (!rst_n) ended && !crc_stop && stable_stop);
  c_stop_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      ended && !crc_stop && !stable_stop && job_iters == max_iter);
  c_stop_request :
  cover property (@(posedge clk) disable iff (!rst_n) job_done && stopped);
  c_stop_parity :
  cover property (@(posedge clk) disable iff (!rst_n) job_done && !stopped && job_status == ST_PARITY);
  c_stop_bus_err :
  cover property (@(posedge clk) disable iff (!rst_n) job_done && !stopped && job_status == ST_BUS_ERR);

  // Stop request in every decoder phase
  c_abort_inner :
  cover property (@(posedge clk) disable iff (!rst_n) stop_rise && in_inner);
  c_abort_outer :
  cover property (@(posedge clk) disable iff (!rst_n) stop_rise && in_outer);
  c_abort_pass :
  cover property (@(posedge clk) disable iff (!rst_n) stop_rise && in_pass);

endmodule

bind rsc_iter_ctrl rsc_iter_ctrl_cov #(
    .S(S)
) u_rsc_iter_ctrl_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_start),
    .job_stop       (job_stop),
    .max_iter       (max_iter),
    .stop_mask      (stop_mask),
    .crc_len        (crc_len),
    .job_done       (job_done),
    .job_status     (job_status),
    .job_iters      (job_iters),
    .inner_start    (inner_start),
    .inner_done     (inner_done),
    .outer_start    (outer_start),
    .outer_lane_done(outer_lane_done),
    .pass_start     (pass_start),
    .pass_done      (pass_done),
    .pass_crc       (pass_crc),
    .pass_changed   (pass_changed)
);
