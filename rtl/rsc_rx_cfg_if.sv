// Receive path configuration and status

interface rsc_rx_cfg_if
  import rsc_pkg::*;
();

  logic rx_enable;
  logic [NUM_CHANNELS-1:0] ch_enable;
  logic [NUM_CHANNELS-1:0][WEIGHT_W-1:0] ch_weight;
  logic [SLOT_W-1:0] rx_slot;
  logic [GEN_W-1:0] rx_generation;
  logic rx_slot_valid;
  logic [N_W-1:0] rx_n;
  logic [W_W-1:0] rx_w;
  logic [MARKER_LEN-1:0] marker;
  logic [SYNC_THRESH_W-1:0] thresh_acquire;
  logic [SYNC_THRESH_W-1:0] thresh_track;
  logic [SYNC_THRESH_W-1:0] thresh_channel;
  logic [SYNC_MISS_W-1:0] flywheel_max;

  // Status and event pulses for statistics
  sync_state_e sync_state;
  logic ev_frame;
  logic ev_flywheel;
  logic ev_slip;
  logic ev_loss;
  logic ev_inverted;
  logic ev_deskew;
  logic ev_overflow;

  modport regfile(
      output rx_enable,
      output ch_enable,
      output ch_weight,
      output rx_slot,
      output rx_generation,
      output rx_slot_valid,
      output rx_n,
      output rx_w,
      output marker,
      output thresh_acquire,
      output thresh_track,
      output thresh_channel,
      output flywheel_max,
      input sync_state,
      input ev_frame,
      input ev_flywheel,
      input ev_slip,
      input ev_loss,
      input ev_inverted,
      input ev_deskew,
      input ev_overflow
  );

  modport ingress(input rx_enable, input ch_enable, input rx_slot_valid, output ev_overflow);

  modport sync(
      input rx_enable,
      input ch_enable,
      input ch_weight,
      input rx_slot,
      input rx_generation,
      input rx_slot_valid,
      input rx_n,
      input rx_w,
      input marker,
      input thresh_acquire,
      input thresh_track,
      input thresh_channel,
      input flywheel_max,
      output sync_state,
      output ev_frame,
      output ev_flywheel,
      output ev_slip,
      output ev_loss,
      output ev_inverted,
      output ev_deskew
  );

endinterface
