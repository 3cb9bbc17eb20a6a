// Receive path configuration and status

interface rsc_rx_cfg_if
  import rsc_pkg::*;
();

  logic rx_enable;
  logic [1:0] ch_enable;
  logic [1:0][WEIGHT_W-1:0] ch_weight;
  logic [SLOT_W-1:0] rx_slot;
  logic [GEN_W-1:0] rx_generation;
  logic rx_slot_valid;
  logic [N_W-1:0] rx_n;
  logic [W_W-1:0] rx_w;
  logic [MARKER_LEN-1:0] marker;
  logic [11:0] thresh_acquire;
  logic [11:0] thresh_track;
  logic [3:0] flywheel_max;

  // Status and event pulses for statistics
  logic [2:0] sync_state;
  logic ev_frame;
  logic ev_flywheel;
  logic ev_slip;
  logic ev_loss;
  logic ev_inverted;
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
      output flywheel_max,
      input sync_state,
      input ev_frame,
      input ev_flywheel,
      input ev_slip,
      input ev_loss,
      input ev_inverted,
      input ev_overflow
  );

  modport rx(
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
      input flywheel_max,
      output sync_state,
      output ev_frame,
      output ev_flywheel,
      output ev_slip,
      output ev_loss,
      output ev_inverted,
      output ev_overflow
  );

endinterface
