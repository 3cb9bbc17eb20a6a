// Iteration controller

module rsc_iter_ctrl
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    localparam int unsigned SHIFT_W = 5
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
    input logic    [AXI_ADDR_W-1:0] parity_addr
);

  localparam int unsigned INNER_REACH = TB_DEPTH;
  localparam int unsigned OUTER_REACH = 2 * TB_DEPTH;
  localparam int unsigned REACH_W = W_W + 2;

  typedef enum logic [3:0] {
    IDLE,
    SETUP,
    INNER,
    INNER_END,
    OUTER,
    OUTER_END,
    FINAL_WAIT,
    DRAIN,
    FINISH
  } state_e;

  state_e state;
  logic [ITER_W-1:0] iteration;
  logic [ITER_W-1:0] outer_count;
  logic [N_W-1:0] corrected_last;
  logic [S-1:0] lane_done_seen;
  logic signed [REACH_W-1:0] inner_reach;
  logic signed [REACH_W-1:0] outer_reach;
  logic signed [SHIFT_W-1:0] inner_reach_shift;
  logic signed [SHIFT_W-1:0] outer_reach_shift;
  logic aborted;
  logic parity_seen;
  logic bus_seen;
  logic error_stop;
  logic has_crc;
  logic stop_now;
  logic outer_done;
  logic [ITER_W-1:0] pass_iteration;

  assign has_crc = crc_len != CRC_NONE;
  assign error_stop = job_stop || parity_err || (pass_done && pass_bus_err);
  assign outer_done = &(lane_done_seen | outer_lane_done);

  // Stop after a pass on CRC, stability or the iteration limit
  assign stop_now = (stop_mask[STOP_CRC] && has_crc && pass_crc) ||
      (stop_mask[STOP_STABLE] && pass_iteration >= ITER_W'(2) && !pass_changed) ||
      pass_iteration == max_iter;

  // Drive the warm-up starts
  assign inner_shift = inner_reach_shift;
  assign inner_offset = W_W'(inner_reach);
  assign outer_shift = outer_reach_shift;
  assign outer_offset = W_W'(outer_reach);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= IDLE;
      iteration         <= '0;
      outer_count       <= '0;
      pass_iteration    <= '0;
      corrected_last    <= '0;
      lane_done_seen    <= '0;
      inner_reach       <= '0;
      outer_reach       <= '0;
      inner_reach_shift <= '0;
      outer_reach_shift <= '0;
      half_id           <= '0;
      mode              <= MODE_INNER;
      first_iter        <= 1'b0;
      dec_buffer        <= 1'b0;
      inner_start       <= 1'b0;
      outer_start       <= 1'b0;
      pass_start        <= 1'b0;
      pass_compare      <= 1'b0;
      kill              <= 1'b0;
      feed_stop         <= 1'b0;
      aborted           <= 1'b0;
      parity_seen       <= 1'b0;
      bus_seen          <= 1'b0;
      job_done          <= 1'b0;
      job_status        <= ST_OK;
      job_iters         <= '0;
      job_corrected     <= '0;
      job_err_mem       <= MEM_FRAME;
      job_err_addr      <= '0;
    end else begin
      inner_start <= 1'b0;
      outer_start <= 1'b0;
      pass_start  <= 1'b0;
      kill        <= 1'b0;
      feed_stop   <= 1'b0;
      job_done    <= 1'b0;

      // Collect the lane ends of the outer half
      if (outer_start) begin
        lane_done_seen <= '0;
      end else begin
        lane_done_seen <= lane_done_seen | outer_lane_done;
      end

      // Record errors and the address of the first parity error
      if (state != IDLE && state != FINISH) begin
        if (job_stop) begin
          aborted <= 1'b1;
        end
        if (parity_err && !parity_seen) begin
          parity_seen  <= 1'b1;
          job_err_mem  <= parity_mem;
          job_err_addr <= parity_addr;
        end
        if (pass_done && pass_bus_err) begin
          bus_seen <= 1'b1;
        end
      end

      // Record the results of each pass
      if (pass_done && state != IDLE && state != DRAIN && state != FINISH) begin
        job_iters     <= pass_iteration;
        job_corrected <= 32'(corrected_last);
        job_status    <= (has_crc && !pass_crc) ? ST_CRC_FAIL : ST_OK;
      end

      case (state)
        IDLE: begin
          if (job_start) begin
            state             <= SETUP;
            iteration         <= ITER_W'(1);
            outer_count       <= '0;
            corrected_last    <= '0;
            aborted           <= 1'b0;
            parity_seen       <= 1'b0;
            bus_seen          <= 1'b0;
            inner_reach       <= REACH_W'(w) - REACH_W'(INNER_REACH);
            outer_reach       <= REACH_W'(w) - REACH_W'(OUTER_REACH);
            inner_reach_shift <= -SHIFT_W'(1);
            outer_reach_shift <= -SHIFT_W'(1);
            job_iters         <= '0;
            job_corrected     <= '0;
            job_status        <= ST_OK;
          end
        end

        // Find the segment and offset of local indices -32 and -64
        SETUP: begin
          if (inner_reach < 0) begin
            inner_reach       <= inner_reach + REACH_W'(w);
            inner_reach_shift <= inner_reach_shift - 1'b1;
          end
          if (outer_reach < 0) begin
            outer_reach       <= outer_reach + REACH_W'(w);
            outer_reach_shift <= outer_reach_shift - 1'b1;
          end
          if (error_stop) begin
            kill  <= 1'b1;
            state <= DRAIN;
          end else if (inner_reach >= 0 && outer_reach >= 0 && engines_quiet) begin
            state       <= INNER;
            mode        <= MODE_INNER;
            first_iter  <= 1'b1;
            half_id     <= half_id + 1'b1;
            inner_start <= 1'b1;
          end
        end

        INNER: begin
          if (error_stop || (pass_done && stop_now)) begin
            kill  <= 1'b1;
            state <= DRAIN;
          end else if (inner_done) begin
            feed_stop <= 1'b1;
            state     <= INNER_END;
          end
        end

        // Wait for quiet engines before the mode changes, and for the pass to end because the outer
        // half overwrites the buffer that the pass still compares
        INNER_END: begin
          if (error_stop || (pass_done && stop_now)) begin
            kill  <= 1'b1;
            state <= DRAIN;
          end else if (engines_quiet && !feed_stop && (!pass_busy || pass_done)) begin
            state          <= OUTER;
            mode           <= MODE_OUTER;
            half_id        <= half_id + 1'b1;
            outer_start    <= 1'b1;
            dec_buffer     <= iteration[0];
            corrected_last <= inner_corrected;
          end
        end

        OUTER: begin
          if (error_stop) begin
            kill  <= 1'b1;
            state <= DRAIN;
          end else if (outer_done && !outer_start) begin
            outer_count    <= iteration;
            pass_iteration <= iteration;
            pass_start     <= 1'b1;
            pass_compare   <= stop_mask[STOP_STABLE] && iteration >= ITER_W'(2);
            feed_stop      <= 1'b1;
            state          <= (iteration == max_iter) ? FINAL_WAIT : OUTER_END;
          end
        end

        OUTER_END: begin
          if (error_stop || (pass_done && stop_now)) begin
            kill  <= 1'b1;
            state <= DRAIN;
          end else if (engines_quiet && !feed_stop) begin
            state       <= INNER;
            iteration   <= iteration + 1'b1;
            mode        <= MODE_INNER;
            first_iter  <= 1'b0;
            half_id     <= half_id + 1'b1;
            inner_start <= 1'b1;
          end
        end

        FINAL_WAIT: begin
          if (error_stop) begin
            kill  <= 1'b1;
            state <= DRAIN;
          end else if (pass_done) begin
            state <= FINISH;
          end
        end

        // Let the packer drain its writes
        DRAIN: begin
          if (!pass_busy && !pass_start) begin
            state <= FINISH;
          end
        end

        FINISH: begin
          state    <= IDLE;
          job_done <= 1'b1;
          if (bus_seen) begin
            job_status <= ST_BUS_ERR;
          end else if (parity_seen) begin
            job_status <= ST_PARITY;
          end else if (aborted) begin
            job_status <= ST_ABORTED;
          end
          if (bus_seen || parity_seen || aborted) begin
            job_iters     <= outer_count;
            job_corrected <= 32'(corrected_last);
          end
        end

        default: state <= IDLE;
      endcase
    end
  end

endmodule
