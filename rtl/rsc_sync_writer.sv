// Frame writer of the synchronizer

module rsc_sync_writer
  import rsc_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             step,
    input  llr_t             llr_in,
    input  logic             event_valid,
    input  sync_event_t      event_in,
    output logic             busy,
    output logic             ev_frame,
           rsc_frame_if.sync frame
);

  localparam int unsigned MARK_W = $clog2(MARKER_LEN);

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_MARK,
    WR_DATA,
    WR_FULL,
    WR_PAD,
    WR_LOSS
  } wr_state_e;

  wr_state_e state;
  logic pending;
  sync_event_t held;
  logic reached;
  logic [N_W-1:0] count;
  logic [MARK_W-1:0] mark_left;

  logic capture_inverted;
  logic capture_flywheel;
  logic [SLOT_W-1:0] capture_slot;
  logic [GEN_W-1:0] capture_generation;
  logic [N_W-1:0] capture_n;
  logic [W_W-1:0] capture_w;

  frame_rec_t close_rec;
  frame_rec_t loss_rec;

  assign reached = step && pending && (held.lead == '0);
  assign busy = (state == WR_PAD) || (state == WR_LOSS);

  // Build the records of the closing frame and of a loss
  always_comb begin
    close_rec = '0;
    close_rec.slot = capture_slot;
    close_rec.generation = capture_generation;
    close_rec.inverted = capture_inverted;
    close_rec.flywheel = capture_flywheel;
    close_rec.slip = held.slip;

    loss_rec = '0;
    loss_rec.loss = 1'b1;
    loss_rec.slot = held.slot;
    loss_rec.generation = held.generation;
  end

  // Walk each frame through its marker, data and padding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WR_IDLE;
      pending <= 1'b0;
      held <= '0;
      count <= '0;
      mark_left <= '0;
      capture_inverted <= 1'b0;
      capture_flywheel <= 1'b0;
      capture_slot <= '0;
      capture_generation <= '0;
      capture_n <= '0;
      capture_w <= '0;
      frame.wr_en <= 1'b0;
      frame.wr_first <= 1'b0;
      frame.wr_w <= '0;
      frame.wr_llr <= '0;
      frame.rec_push <= 1'b0;
      frame.rec <= '0;
      ev_frame <= 1'b0;
    end else begin
      frame.wr_en <= 1'b0;
      frame.wr_first <= 1'b0;
      frame.rec_push <= 1'b0;
      ev_frame <= 1'b0;

      // Count the event down to the first symbol of its marker
      if (event_valid) begin
        pending <= 1'b1;
        held <= event_in;
      end else if (reached) begin
        pending <= 1'b0;
      end else if (step && pending) begin
        held.lead <= held.lead - SYNC_LEAD_W'(1);
      end

      unique case (state)
        WR_IDLE: begin
          if (reached) begin
            if (held.loss) begin
              state <= WR_LOSS;
            end else if (held.capture) begin
              state <= WR_MARK;
            end
          end
        end

        WR_MARK: begin
          if (step) begin
            if (mark_left == '0) begin
              frame.wr_en <= 1'b1;
              frame.wr_first <= 1'b1;
              frame.wr_w <= capture_w;
              frame.wr_llr <= capture_inverted ? -llr_in : llr_in;
              count <= N_W'(1);
              state <= (capture_n == N_W'(1)) ? WR_FULL : WR_DATA;
            end else begin
              mark_left <= mark_left - MARK_W'(1);
            end
          end
        end

        // The marker arrived early, so pad the rest of the frame with erasures
        WR_DATA: begin
          if (reached) begin
            state <= WR_PAD;
          end else if (step) begin
            frame.wr_en <= 1'b1;
            frame.wr_llr <= capture_inverted ? -llr_in : llr_in;
            count <= count + N_W'(1);
            if (count + N_W'(1) == capture_n) begin
              state <= WR_FULL;
            end
          end
        end

        // Symbols past N belong to a late marker and are dropped
        WR_FULL: begin
          if (reached) begin
            frame.rec_push <= 1'b1;
            frame.rec <= close_rec;
            ev_frame <= 1'b1;
            state <= held.loss ? WR_LOSS : (held.capture ? WR_MARK : WR_IDLE);
          end
        end

        WR_PAD: begin
          if (count != capture_n) begin
            frame.wr_en <= 1'b1;
            frame.wr_llr <= '0;
            count <= count + N_W'(1);
          end else begin
            frame.rec_push <= 1'b1;
            frame.rec <= close_rec;
            ev_frame <= 1'b1;
            state <= held.loss ? WR_LOSS : (held.capture ? WR_MARK : WR_IDLE);
          end
        end

        WR_LOSS: begin
          frame.rec_push <= 1'b1;
          frame.rec <= loss_rec;
          state <= WR_IDLE;
        end

        default: state <= WR_IDLE;
      endcase

      // Take the next frame's attributes once its marker is reached
      if (reached && held.capture) begin
        mark_left <= MARK_W'(MARKER_LEN - 1);
        capture_inverted <= held.inverted;
        capture_flywheel <= held.flywheel;
        capture_slot <= held.slot;
        capture_generation <= held.generation;
        capture_n <= held.n;
        capture_w <= held.w;
      end
    end
  end

endmodule
