// Channel delay and polarity alignment

module rsc_sync_align
  import rsc_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           step,
    input  logic                                           primed,
    input  logic                                           tracking,
    input  logic                                           period_end,
    input  sync_offset_t                                   offset,
    input  logic                                           frame_inverted,
    input  logic         [ NUM_CHANNELS-1:0]               ch_enable,
    input  logic         [SYNC_THRESH_W-1:0]               thresh,
    input  logic signed  [  SYNC_CORR_W-1:0]               corr_a,
    input  logic signed  [  SYNC_CORR_W-1:0]               corr_b,
    output logic         [ NUM_CHANNELS-1:0][DESKEW_W-1:0] delay,
    output logic         [ NUM_CHANNELS-1:0]               invert,
    output logic                                           ev_deskew
);

  localparam int unsigned WINDOW_W = $clog2(SYNC_WINDOW) + 2;
  localparam int unsigned DELAY_SUM_W = DESKEW_W + 2;

  // Steps between a channel's correlator output and the combined one, beyond the delay
  localparam int unsigned CHANNEL_LEAD = 1 + SYNC_COMBINE_STAGES;

  // Offset, below the marker hit, of the step before the marker's first symbol reaches the tap
  localparam int unsigned FLIP_LAG = SYNC_CORR_STAGES + MARKER_LEN + CHANNEL_LEAD;

  typedef logic signed [WINDOW_W-1:0] window_t;
  typedef logic signed [DELAY_SUM_W-1:0] delay_sum_t;

  logic signed [SYNC_CORR_W-1:0] corr[NUM_CHANNELS];
  sync_offset_t chan_offset[NUM_CHANNELS];
  logic [SYNC_THRESH_W-1:0] magnitude[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] in_window;
  logic [NUM_CHANNELS-1:0] hit;
  logic [NUM_CHANNELS-1:0] take;

  logic [NUM_CHANNELS-1:0] found_q;
  logic [SYNC_THRESH_W-1:0] best_magnitude_q[NUM_CHANNELS];
  window_t best_offset_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] best_polarity_q;

  logic [DESKEW_W-1:0] delay_min;
  sync_offset_t last_offset;
  logic decide;
  logic decided;
  logic apply;
  logic both;
  logic [NUM_CHANNELS-1:0] effective_polarity;
  delay_sum_t target[NUM_CHANNELS];
  delay_sum_t target_lo;
  delay_sum_t target_hi;
  delay_sum_t shift;
  delay_sum_t shifted[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0][DESKEW_W-1:0] delay_d;
  logic [NUM_CHANNELS-1:0] invert_d;
  logic [NUM_CHANNELS-1:0] flip_pending;
  sync_offset_t flip_at[NUM_CHANNELS];
  sync_offset_t flip_at_d[NUM_CHANNELS];

  assign corr[CH_A] = corr_a;
  assign corr[CH_B] = corr_b;

  // Place each channel's correlator output against the expected marker end
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_offset[c] = offset + sync_offset_t'(delay[c]) + sync_offset_t'(CHANNEL_LEAD);
      magnitude[c] = SYNC_THRESH_W'(corr[c] < 0 ? -corr[c] : corr[c]);
      in_window[c] = tracking && !decided &&
          (chan_offset[c] >= -sync_offset_t'(SYNC_WINDOW)) &&
          (chan_offset[c] <= sync_offset_t'(SYNC_WINDOW));
      hit[c] = primed && ch_enable[c] && (magnitude[c] >= thresh);
      take[c] = in_window[c] && hit[c] && (!found_q[c] || (magnitude[c] > best_magnitude_q[c]));
    end
  end

  // Decide once per frame, after the later of the two windows
  assign delay_min = (delay[CH_A] < delay[CH_B]) ? delay[CH_A] : delay[CH_B];
  assign last_offset = offset + sync_offset_t'(delay_min) + sync_offset_t'(CHANNEL_LEAD);
  assign decide = step && tracking && !decided && (last_offset == sync_offset_t'(SYNC_WINDOW));
  assign both = (&ch_enable) && (&found_q);

  // Move each channel onto the expected timing when the two disagree
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      target[c] = delay_sum_t'(delay[c]) - delay_sum_t'(best_offset_q[c]);
    end
    target_lo = (target[CH_A] < target[CH_B]) ? target[CH_A] : target[CH_B];
    target_hi = (target[CH_A] < target[CH_B]) ? target[CH_B] : target[CH_A];

    // Shift both when one leaves the range. The combined stream then slips by the shift.
    if (target_lo < delay_sum_t'(DESKEW_MIN)) begin
      shift = delay_sum_t'(DESKEW_MIN) - target_lo;
    end else if (target_hi > delay_sum_t'(DESKEW_MAX)) begin
      shift = delay_sum_t'(DESKEW_MAX) - target_hi;
    end else begin
      shift = '0;
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      shifted[c] = target[c] + shift;
      if (shifted[c] < delay_sum_t'(DESKEW_MIN)) begin
        shifted[c] = delay_sum_t'(DESKEW_MIN);
      end else if (shifted[c] > delay_sum_t'(DESKEW_MAX)) begin
        shifted[c] = delay_sum_t'(DESKEW_MAX);
      end
    end

    delay_d = delay;
    if (both && (best_offset_q[CH_A] != best_offset_q[CH_B])) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        delay_d[c] = DESKEW_W'(shifted[c]);
      end
    end
  end

  // Flip the channel whose polarity differs from the frame's
  always_comb begin
    effective_polarity = best_polarity_q ^ invert;
    invert_d = invert;
    if (both && (effective_polarity[CH_A] != effective_polarity[CH_B])) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        invert_d[c] = invert[c] ^ (effective_polarity[c] != frame_inverted);
      end
    end
  end

  // Place each polarity change on the first marker symbol at the channel's tap
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      flip_at_d[c] = sync_offset_t'(best_offset_q[c]) + sync_offset_t'(delay_d[c]) -
          sync_offset_t'(delay[c]) - sync_offset_t'(FLIP_LAG);
    end
  end

  // Track the window bests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_q <= '0;
      best_polarity_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        best_magnitude_q[c] <= '0;
        best_offset_q[c] <= '0;
      end
    end else if (!tracking || apply) begin
      found_q <= '0;
    end else if (step) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (take[c]) begin
          found_q[c] <= 1'b1;
          best_magnitude_q[c] <= magnitude[c];
          best_offset_q[c] <= window_t'(chan_offset[c]);
          best_polarity_q[c] <= corr[c][SYNC_CORR_W-1];
        end
      end
    end
  end

  // Apply the new delays one clock after the decision. A polarity change waits until the
  // marker's first symbol reaches the tap, because the tap still carries the end of the
  // previous frame, which must keep its own polarity.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided <= 1'b0;
      apply   <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        delay[c]   <= DESKEW_W'(DESKEW_NOMINAL);
        flip_at[c] <= '0;
      end
      invert <= '0;
      flip_pending <= '0;
      ev_deskew <= 1'b0;
    end else begin
      apply <= decide;
      ev_deskew <= 1'b0;
      if (period_end) begin
        decided <= 1'b0;
      end else if (decide) begin
        decided <= 1'b1;
      end

      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!tracking) begin
          flip_pending[c] <= 1'b0;
        end else if (apply) begin
          flip_pending[c] <= invert_d[c] != invert[c];
          flip_at[c] <= flip_at_d[c];
        end else if (step && flip_pending[c] && (offset >= flip_at[c])) begin
          flip_pending[c] <= 1'b0;
          invert[c] <= !invert[c];
        end
      end

      if (apply) begin
        delay <= delay_d;
        ev_deskew <= (delay_d != delay) || (invert_d != invert);
      end
    end
  end

endmodule
