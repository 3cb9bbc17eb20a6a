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
  logic pending_next;
  sync_event_t held_next;
  sync_event_t boundary;
  logic reached;
  logic apply;
  sync_event_t applied;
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

  // Apply an event when the record of the frame it closes is pushed. A frame closed early keeps
  // its own attributes through the padding, so the reached event waits in boundary until then.
  assign applied = (state == WR_PAD) ? boundary : held;
  assign apply = (reached && (state != WR_DATA)) || ((state == WR_PAD) && (count == capture_n));

  // Choose the state behind an applied event
  function automatic wr_state_e after_event(logic loss, logic capture);
    if (loss) return WR_LOSS;
    if (capture) return WR_MARK;
    return WR_IDLE;
  endfunction

  // Build the records of the closing frame and of a loss
  always_comb begin
    close_rec = '0;
    close_rec.slot = capture_slot;
    close_rec.generation = capture_generation;
    close_rec.inverted = capture_inverted;
    close_rec.flywheel = capture_flywheel;
    close_rec.slip = applied.slip;

    loss_rec = '0;
    loss_rec.loss = 1'b1;
    loss_rec.slot = boundary.slot;
    loss_rec.generation = boundary.generation;
  end

  // Queue two events, each counting down to the first symbol of its marker. A loss and the
  // capture of a search window that ends before the loss is reached are both pending at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      held <= '0;
      pending_next <= 1'b0;
      held_next <= '0;
    end else if (reached) begin
      pending <= pending_next || event_valid;
      held <= event_in;
      if (pending_next) begin
        held <= held_next;
        held.lead <= held_next.lead - SYNC_LEAD_W'(1);
      end
      pending_next <= pending_next && event_valid;
      held_next <= event_in;
    end else begin
      if (step && pending) begin
        held.lead <= held.lead - SYNC_LEAD_W'(1);
      end
      if (step && pending_next) begin
        held_next.lead <= held_next.lead - SYNC_LEAD_W'(1);
      end
      if (event_valid && pending) begin
        pending_next <= 1'b1;
        held_next <= event_in;
      end else if (event_valid) begin
        pending <= 1'b1;
        held <= event_in;
      end
    end
  end

  // Walk each frame through its marker, data and padding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WR_IDLE;
      boundary <= '0;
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

      if (reached) begin
        boundary <= held;
      end

      unique case (state)
        WR_IDLE: begin
          if (reached) begin
            state <= after_event(applied.loss, applied.capture);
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
            state <= after_event(applied.loss, applied.capture);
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
            state <= after_event(applied.loss, applied.capture);
          end
        end

        WR_LOSS: begin
          frame.rec_push <= 1'b1;
          frame.rec <= loss_rec;
          state <= WR_IDLE;
        end

        default: state <= WR_IDLE;
      endcase

      // Take the next frame's attributes once the closing frame's record is out
      if (apply && applied.capture) begin
        mark_left <= MARK_W'(MARKER_LEN - 1);
        count <= '0;
        capture_inverted <= applied.inverted;
        capture_flywheel <= applied.flywheel;
        capture_slot <= applied.slot;
        capture_generation <= applied.generation;
        capture_n <= applied.n;
        capture_w <= applied.w;
      end
    end
  end

endmodule
