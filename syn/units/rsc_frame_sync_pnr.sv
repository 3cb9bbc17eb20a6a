// Frame synchronizer layout top

module rsc_frame_sync_pnr
  import rsc_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Symbols from ingress
    output logic                                          sym_ready,
    input  logic                                          sym_step,
    input  sym_t        [ NUM_CHANNELS-1:0]               sym_sym,
    // Configuration and status
    input  logic                                          rx_enable,
    input  logic        [ NUM_CHANNELS-1:0]               ch_enable,
    input  logic        [ NUM_CHANNELS-1:0][WEIGHT_W-1:0] ch_weight,
    input  logic        [       SLOT_W-1:0]               rx_slot,
    input  logic        [        GEN_W-1:0]               rx_generation,
    input  logic                                          rx_slot_valid,
    input  logic        [          N_W-1:0]               rx_n,
    input  logic        [          W_W-1:0]               rx_w,
    input  logic        [   MARKER_LEN-1:0]               marker,
    input  logic        [SYNC_THRESH_W-1:0]               thresh_acquire,
    input  logic        [SYNC_THRESH_W-1:0]               thresh_track,
    input  logic        [SYNC_THRESH_W-1:0]               thresh_channel,
    input  logic        [  SYNC_MISS_W-1:0]               flywheel_max,
    output sync_state_e                                   sync_state,
    output logic                                          ev_frame,
    output logic                                          ev_flywheel,
    output logic                                          ev_slip,
    output logic                                          ev_loss,
    output logic                                          ev_inverted,
    output logic                                          ev_deskew,
    // Frames to the LLR store
    input  logic                                          frame_ready,
    output logic                                          frame_wr_en,
    output logic                                          frame_wr_first,
    output logic        [          W_W-1:0]               frame_wr_w,
    output llr_t                                          frame_wr_llr,
    output logic                                          frame_rec_push,
    output frame_rec_t                                    frame_rec
);

  rsc_rx_sym_if sym ();
  rsc_rx_cfg_if cfg ();
  rsc_frame_if frame ();

  // Symbols
  assign sym_ready = sym.ready;
  assign sym.step = sym_step;
  assign sym.sym = sym_sym;

  // Configuration
  assign cfg.rx_enable = rx_enable;
  assign cfg.ch_enable = ch_enable;
  assign cfg.ch_weight = ch_weight;
  assign cfg.rx_slot = rx_slot;
  assign cfg.rx_generation = rx_generation;
  assign cfg.rx_slot_valid = rx_slot_valid;
  assign cfg.rx_n = rx_n;
  assign cfg.rx_w = rx_w;
  assign cfg.marker = marker;
  assign cfg.thresh_acquire = thresh_acquire;
  assign cfg.thresh_track = thresh_track;
  assign cfg.thresh_channel = thresh_channel;
  assign cfg.flywheel_max = flywheel_max;
  assign cfg.ev_overflow = 1'b0;

  // Status
  assign sync_state = cfg.sync_state;
  assign ev_frame = cfg.ev_frame;
  assign ev_flywheel = cfg.ev_flywheel;
  assign ev_slip = cfg.ev_slip;
  assign ev_loss = cfg.ev_loss;
  assign ev_inverted = cfg.ev_inverted;
  assign ev_deskew = cfg.ev_deskew;

  // Frames
  assign frame.ready = frame_ready;
  assign frame_wr_en = frame.wr_en;
  assign frame_wr_first = frame.wr_first;
  assign frame_wr_w = frame.wr_w;
  assign frame_wr_llr = frame.wr_llr;
  assign frame_rec_push = frame.rec_push;
  assign frame_rec = frame.rec;

  rsc_frame_sync u_frame_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .sym  (sym),
      .cfg  (cfg),
      .frame(frame)
  );

endmodule
