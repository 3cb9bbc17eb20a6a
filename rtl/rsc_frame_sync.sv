// Frame synchronizer

module rsc_frame_sync
  import rsc_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          rsc_rx_sym_if.sync sym,
          rsc_rx_cfg_if.sync cfg,
          rsc_frame_if.sync  frame
);

  // Symbols until the combined correlator window holds received data at the reset delay
  localparam int unsigned PRIME_STEPS =
      MARKER_LEN + DESKEW_NOMINAL + SYNC_CORR_STAGES + SYNC_COMBINE_STAGES + 1;
  localparam int unsigned PRIME_W = $clog2(PRIME_STEPS + 1);
  localparam int unsigned PRODUCT_W = CH_SYM_W + WEIGHT_W + 1;
  localparam int unsigned COMBINE_W = PRODUCT_W + 1;
  localparam int unsigned ROUND_SHIFT = 3;

  logic step;
  logic busy;
  logic [PRIME_W-1:0] prime_count;
  logic primed;

  sym_t [NUM_CHANNELS-1:0][MARKER_LEN-1:0] chan_window;
  ch_sym_t [NUM_CHANNELS-1:0] chan_sym;
  logic signed [SYNC_CORR_W-1:0] chan_corr[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0][DESKEW_W-1:0] delay;
  logic [NUM_CHANNELS-1:0] invert;

  logic signed [PRODUCT_W-1:0] product[NUM_CHANNELS];
  logic signed [PRODUCT_W-1:0] product_q[NUM_CHANNELS];
  logic signed [COMBINE_W-1:0] sum;
  logic signed [COMBINE_W-1:0] scaled;
  llr_t combined;
  llr_t [SYNC_DELAY-1:0] line;
  logic signed [SYNC_CORR_W-1:0] corr;

  logic tracking;
  logic period_end;
  sync_offset_t offset;
  logic frame_inverted;
  logic event_valid;
  sync_event_t event_out;

  // Advance everything on each symbol pair
  assign step = sym.step;
  assign sym.ready = frame.ready && !busy;

  // Count symbols until the correlators hold received data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prime_count <= '0;
    end else if (step && !primed) begin
      prime_count <= prime_count + PRIME_W'(1);
    end
  end

  assign primed = (prime_count == PRIME_W'(PRIME_STEPS));

  // Correlate and deskew each channel on its own
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    rsc_sync_deskew u_deskew (
        .clk    (clk),
        .step   (step),
        .sym_in (sym.sym[c]),
        .delay  (delay[c]),
        .invert (invert[c]),
        .window (chan_window[c]),
        .sym_out(chan_sym[c])
    );

    rsc_sync_corr u_corr (
        .clk   (clk),
        .step  (step),
        .marker(cfg.marker),
        .window(chan_window[c]),
        .corr  (chan_corr[c])
    );

    assign product[c] = chan_sym[c] * $signed({1'b0, cfg.ch_weight[c]});

    // Register the weighted symbol
    always_ff @(posedge clk) begin
      if (step) begin
        product_q[c] <= product[c];
      end
    end
  end

  rsc_sync_align u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (step),
      .primed        (primed),
      .tracking      (tracking),
      .period_end    (period_end),
      .offset        (offset),
      .frame_inverted(frame_inverted),
      .ch_enable     (cfg.ch_enable),
      .thresh        (cfg.thresh_channel),
      .corr_a        (chan_corr[CH_A]),
      .corr_b        (chan_corr[CH_B]),
      .delay         (delay),
      .invert        (invert),
      .ev_deskew     (cfg.ev_deskew)
  );

  // Combine the aligned channels with their weights
  always_comb begin
    sum = COMBINE_W'(product_q[CH_A]) + COMBINE_W'(product_q[CH_B]) + COMBINE_W'(1 << (ROUND_SHIFT - 1));
    scaled = sum >>> ROUND_SHIFT;
    if (scaled > COMBINE_W'(LLR_MAX)) begin
      combined = llr_t'(LLR_MAX);
    end else if (scaled < -COMBINE_W'(LLR_MAX)) begin
      combined = -llr_t'(LLR_MAX);
    end else begin
      combined = llr_t'(scaled);
    end
  end

  // Hold the combined stream until the marker decision is made
  always_ff @(posedge clk) begin
    if (step) begin
      line <= {line[SYNC_DELAY-2:0], combined};
    end
  end

  rsc_sync_corr u_corr (
      .clk   (clk),
      .step  (step),
      .marker(cfg.marker),
      .window(line[MARKER_LEN-1:0]),
      .corr  (corr)
  );

  rsc_sync_fsm u_fsm (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (step),
      .primed        (primed),
      .corr          (corr),
      .thresh_acquire(cfg.thresh_acquire),
      .thresh_track  (cfg.thresh_track),
      .flywheel_max  (cfg.flywheel_max),
      .rx_slot_valid (cfg.rx_slot_valid),
      .rx_slot       (cfg.rx_slot),
      .rx_generation (cfg.rx_generation),
      .rx_n          (cfg.rx_n),
      .rx_w          (cfg.rx_w),
      .state         (cfg.sync_state),
      .tracking      (tracking),
      .period_end    (period_end),
      .offset        (offset),
      .frame_inverted(frame_inverted),
      .event_valid   (event_valid),
      .event_out     (event_out),
      .ev_flywheel   (cfg.ev_flywheel),
      .ev_slip       (cfg.ev_slip),
      .ev_loss       (cfg.ev_loss),
      .ev_inverted   (cfg.ev_inverted)
  );

  rsc_sync_writer u_writer (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .llr_in     (line[SYNC_DELAY-1]),
      .event_valid(event_valid),
      .event_in   (event_out),
      .busy       (busy),
      .ev_frame   (cfg.ev_frame),
      .frame      (frame)
  );

endmodule
