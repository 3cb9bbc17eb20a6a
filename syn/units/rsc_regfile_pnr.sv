// Register file layout top

module rsc_regfile_pnr
  import rsc_pkg::*;
#(
    parameter  int unsigned S          = S_LARGE,
    parameter  int unsigned STEPS      = 1,
    // Slots laid out, a quarter of the product's
    parameter  int unsigned SLOTS      = 1,
    localparam int unsigned RING_IDX_W = 16
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    // Slot configuration
    output logic                       cfg_enable,
    input  logic          [SLOT_W-1:0] cfg_sel_slot,
    output logic                       cfg_slot_committed,
    output slot_cfg_t                  cfg_slot_cfg,
    output slot_derived_t              cfg_slot_der,
    output trellis_t                   cfg_trellis_outer,
    output trellis_t                   cfg_trellis_inner,
    input  logic                       cfg_job_active,

    // Receive path
    output logic                                          rx_enable,
    output logic        [ NUM_CHANNELS-1:0]               rx_ch_enable,
    output logic        [ NUM_CHANNELS-1:0][WEIGHT_W-1:0] rx_ch_weight,
    output logic        [       SLOT_W-1:0]               rx_slot,
    output logic        [        GEN_W-1:0]               rx_generation,
    output logic                                          rx_slot_valid,
    output logic        [          N_W-1:0]               rx_n,
    output logic        [          W_W-1:0]               rx_w,
    output logic        [   MARKER_LEN-1:0]               rx_marker,
    output logic        [SYNC_THRESH_W-1:0]               rx_thresh_acquire,
    output logic        [SYNC_THRESH_W-1:0]               rx_thresh_track,
    output logic        [SYNC_THRESH_W-1:0]               rx_thresh_channel,
    output logic        [  SYNC_MISS_W-1:0]               rx_flywheel_max,
    input  sync_state_e                                   rx_sync_state,
    input  logic                                          rx_ev_frame,
    input  logic                                          rx_ev_flywheel,
    input  logic                                          rx_ev_slip,
    input  logic                                          rx_ev_loss,
    input  logic                                          rx_ev_inverted,
    input  logic                                          rx_ev_deskew,
    input  logic                                          rx_ev_overflow,

    // Rings and error log
    output logic    [AXI_ADDR_W-1:0] job_sq_base,
    output logic    [           3:0] job_sq_log2_size,
    output logic    [RING_IDX_W-1:0] job_sq_tail,
    input  logic    [RING_IDX_W-1:0] job_sq_head,
    output logic    [AXI_ADDR_W-1:0] job_cq_base,
    output logic    [           3:0] job_cq_log2_size,
    output logic    [RING_IDX_W-1:0] job_cq_head,
    input  logic    [RING_IDX_W-1:0] job_cq_tail,
    output logic                     job_abort_req,
    output logic    [RING_IDX_W-1:0] job_abort_index,
    output logic                     job_halt_clear,
    input  logic                     job_halted,
    input  logic                     job_cpl_event,
    input  status_e                  job_cpl_status,
    input  logic    [    ITER_W-1:0] job_cpl_iters,
    input  logic                     job_cpl_okay_handshake,
    input  logic                     job_err_valid,
    input  logic    [           3:0] job_err_source,
    input  logic    [           7:0] job_err_code,
    input  logic    [RING_IDX_W-1:0] job_err_sq_index,
    input  logic    [          31:0] job_err_tag,
    input  logic    [AXI_ADDR_W-1:0] job_err_addr
);

  rsc_cfg_if cfg ();
  rsc_rx_cfg_if rx ();
  rsc_job_ctl_if job ();

  // Slot configuration
  assign cfg_enable = cfg.enable;
  assign cfg.sel_slot = cfg_sel_slot;
  assign cfg_slot_committed = cfg.slot_committed;
  assign cfg_slot_cfg = cfg.slot_cfg;
  assign cfg_slot_der = cfg.slot_der;
  assign cfg_trellis_outer = cfg.trellis_outer;
  assign cfg_trellis_inner = cfg.trellis_inner;
  assign cfg.job_active = cfg_job_active;

  // Receive path
  assign rx_enable = rx.rx_enable;
  assign rx_ch_enable = rx.ch_enable;
  assign rx_ch_weight = rx.ch_weight;
  assign rx_slot = rx.rx_slot;
  assign rx_generation = rx.rx_generation;
  assign rx_slot_valid = rx.rx_slot_valid;
  assign rx_n = rx.rx_n;
  assign rx_w = rx.rx_w;
  assign rx_marker = rx.marker;
  assign rx_thresh_acquire = rx.thresh_acquire;
  assign rx_thresh_track = rx.thresh_track;
  assign rx_thresh_channel = rx.thresh_channel;
  assign rx_flywheel_max = rx.flywheel_max;
  assign rx.sync_state = rx_sync_state;
  assign rx.ev_frame = rx_ev_frame;
  assign rx.ev_flywheel = rx_ev_flywheel;
  assign rx.ev_slip = rx_ev_slip;
  assign rx.ev_loss = rx_ev_loss;
  assign rx.ev_inverted = rx_ev_inverted;
  assign rx.ev_deskew = rx_ev_deskew;
  assign rx.ev_overflow = rx_ev_overflow;

  // Rings and error log
  assign job_sq_base = job.sq_base;
  assign job_sq_log2_size = job.sq_log2_size;
  assign job_sq_tail = job.sq_tail;
  assign job.sq_head = job_sq_head;
  assign job_cq_base = job.cq_base;
  assign job_cq_log2_size = job.cq_log2_size;
  assign job_cq_head = job.cq_head;
  assign job.cq_tail = job_cq_tail;
  assign job_abort_req = job.abort_req;
  assign job_abort_index = job.abort_index;
  assign job_halt_clear = job.halt_clear;
  assign job.halted = job_halted;
  assign job.cpl_event = job_cpl_event;
  assign job.cpl_status = job_cpl_status;
  assign job.cpl_iters = job_cpl_iters;
  assign job.cpl_okay_handshake = job_cpl_okay_handshake;
  assign job.err_valid = job_err_valid;
  assign job.err_source = job_err_source;
  assign job.err_code = job_err_code;
  assign job.err_sq_index = job_err_sq_index;
  assign job.err_tag = job_err_tag;
  assign job.err_addr = job_err_addr;

  rsc_regfile #(
      .S    (S),
      .STEPS(STEPS),
      .SLOTS(SLOTS)
  ) u_regfile (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .cfg        (cfg),
      .rx         (rx),
      .job        (job)
  );

endmodule
