// Frame synchronizer state machine

module rsc_sync_fsm
  import rsc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             step,
    input  logic                             primed,
    input  logic signed  [  SYNC_CORR_W-1:0] corr,
    input  logic         [SYNC_THRESH_W-1:0] thresh_acquire,
    input  logic         [SYNC_THRESH_W-1:0] thresh_track,
    input  logic         [  SYNC_MISS_W-1:0] flywheel_max,
    input  logic                             rx_slot_valid,
    input  logic         [       SLOT_W-1:0] rx_slot,
    input  logic         [        GEN_W-1:0] rx_generation,
    input  logic         [          N_W-1:0] rx_n,
    input  logic         [          W_W-1:0] rx_w,
    output sync_state_e                      state,
    output logic                             tracking,
    output logic                             period_end,
    output sync_offset_t                     offset,
    output logic                             frame_inverted,
    output logic                             event_valid,
    output sync_event_t                      event_out,
    output logic                             ev_flywheel,
    output logic                             ev_slip,
    output logic                             ev_loss,
    output logic                             ev_inverted
);

  logic [SYNC_THRESH_W-1:0] magnitude;
  logic [SYNC_THRESH_W-1:0] thresh;
  logic hit;
  logic slot_ok;
  logic opening;
  logic in_window;
  sync_offset_t sample_offset;
  logic take;
  logic window_end;
  sync_offset_t reload;

  logic window_open;
  logic found_q;
  logic [SYNC_THRESH_W-1:0] best_magnitude_q;
  sync_offset_t best_offset_q;
  logic best_polarity_q;
  logic [SYNC_MISS_W-1:0] misses;

  logic found_d;
  sync_offset_t best_offset_d;
  logic best_polarity_d;
  logic [SYNC_MISS_W-1:0] miss_limit;
  logic lose;

  assign tracking = (state == SYNC_LOCK) || (state == SYNC_FLYWHEEL);
  assign period_end = step && window_end;
  assign slot_ok = rx_slot_valid && (rx_n != '0);

  // Compare this sample against the threshold of the state
  assign magnitude = SYNC_THRESH_W'(corr < 0 ? -corr : corr);
  assign thresh = tracking ? thresh_track : thresh_acquire;
  assign hit = primed && (magnitude >= thresh);

  // Open a search window on the first hit, else look around the expected marker
  assign opening = (state == SYNC_SEARCH) && !window_open && hit && slot_ok;
  assign sample_offset = opening ? '0 : offset;
  assign in_window = (state == SYNC_SEARCH) ? (window_open || opening) :
      ((offset >= -sync_offset_t'(SYNC_WINDOW)) && (offset <= sync_offset_t'(SYNC_WINDOW)));
  assign window_end = in_window && (sample_offset == sync_offset_t'(SYNC_WINDOW));

  // Keep the strongest hit of the window, the earliest on a tie
  assign take = in_window && hit && (!found_q || (magnitude > best_magnitude_q));
  assign found_d = found_q || take;
  assign best_offset_d = take ? sample_offset : best_offset_q;
  assign best_polarity_d = take ? corr[SYNC_CORR_W-1] : best_polarity_q;

  assign miss_limit = (flywheel_max == '0) ? SYNC_MISS_W'(1) : flywheel_max;
  assign lose = (misses + SYNC_MISS_W'(1)) >= miss_limit;

  // Build the boundary event at the end of a window
  always_comb begin
    event_valid = 1'b0;
    event_out = '0;
    event_out.slot = rx_slot;
    event_out.generation = rx_generation;
    event_out.n = rx_n;
    event_out.w = rx_w;
    event_out.inverted = frame_inverted;
    event_out.lead = SYNC_LEAD_W'(SYNC_EVENT_LEAD - 1);
    if (step && window_end) begin
      event_valid = 1'b1;
      if (found_d && slot_ok) begin
        event_out.capture = 1'b1;
        event_out.inverted = best_polarity_d;
        event_out.lead = SYNC_LEAD_W'(sync_offset_t'(SYNC_EVENT_LEAD - 1) + best_offset_d);
        if (state != SYNC_SEARCH) begin
          event_out.slip = 16'(best_offset_d);
        end
      end else if (tracking && slot_ok && !lose) begin
        event_out.capture  = 1'b1;
        event_out.flywheel = 1'b1;
      end else if (tracking) begin
        event_out.loss = 1'b1;
      end else if (state == SYNC_SEARCH) begin
        event_valid = 1'b0;
      end
    end
  end

  // Offset of the sample after a window end, against the next expected marker. It takes rx_n of
  // the same clock as the event, so a slot commit in the window end's clock moves both.
  assign reload = sync_offset_t'(SYNC_WINDOW + 1) - sync_offset_t'(MARKER_LEN) - sync_offset_t'(rx_n);

  // Advance one sample per step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SYNC_SEARCH;
      offset <= '0;
      window_open <= 1'b0;
      found_q <= 1'b0;
      best_magnitude_q <= '0;
      best_offset_q <= '0;
      best_polarity_q <= 1'b0;
      misses <= '0;
      frame_inverted <= 1'b0;
      ev_flywheel <= 1'b0;
      ev_slip <= 1'b0;
      ev_loss <= 1'b0;
      ev_inverted <= 1'b0;
    end else begin
      ev_flywheel <= 1'b0;
      ev_slip <= 1'b0;
      ev_loss <= 1'b0;
      ev_inverted <= 1'b0;
      if (step) begin
        offset <= sample_offset + sync_offset_t'(1);
        if (take) begin
          best_magnitude_q <= magnitude;
        end
        found_q <= found_d;
        best_offset_q <= best_offset_d;
        best_polarity_q <= best_polarity_d;
        if (opening) begin
          window_open <= 1'b1;
        end

        if (window_end) begin
          window_open <= 1'b0;
          found_q <= 1'b0;
          if (found_d && slot_ok) begin
            state <= (state == SYNC_SEARCH) ? SYNC_VERIFY : SYNC_LOCK;
            offset <= reload - best_offset_d;
            misses <= '0;
            frame_inverted <= best_polarity_d;
            ev_slip <= (state != SYNC_SEARCH) && (best_offset_d != '0);
            ev_inverted <= best_polarity_d;
          end else if (tracking && slot_ok && !lose) begin
            state <= SYNC_FLYWHEEL;
            offset <= reload;
            misses <= misses + SYNC_MISS_W'(1);
            ev_flywheel <= 1'b1;
            ev_inverted <= frame_inverted;
          end else begin
            state   <= SYNC_SEARCH;
            misses  <= '0;
            ev_loss <= tracking;
          end
        end
      end
    end
  end

endmodule
