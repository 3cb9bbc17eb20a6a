// Ingress layout top

module rsc_ingress_pnr
  import rsc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // Demodulator streams
    input  logic                    s_a_tvalid,
    output logic                    s_a_tready,
    input  logic [       SYM_W-1:0] s_a_tdata,
    input  logic [             0:0] s_a_tuser,
    input  logic                    s_b_tvalid,
    output logic                    s_b_tready,
    input  logic [       SYM_W-1:0] s_b_tdata,
    input  logic [             0:0] s_b_tuser,
    // Configuration and status
    input  logic                    rx_enable,
    input  logic [NUM_CHANNELS-1:0] ch_enable,
    input  logic                    rx_slot_valid,
    output logic                    ev_overflow,
    // Symbols to the frame synchronizer
    input  logic                    sym_ready,
    output logic                    sym_step,
    output sym_t [NUM_CHANNELS-1:0] sym_sym
);

  rsc_rx_cfg_if cfg ();
  rsc_rx_sym_if sym ();

  // Configuration
  assign cfg.rx_enable = rx_enable;
  assign cfg.ch_enable = ch_enable;
  assign cfg.rx_slot_valid = rx_slot_valid;
  assign ev_overflow = cfg.ev_overflow;

  // Symbols
  assign sym.ready = sym_ready;
  assign sym_step = sym.step;
  assign sym_sym = sym.sym;

  rsc_ingress u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_a_tvalid(s_a_tvalid),
      .s_a_tready(s_a_tready),
      .s_a_tdata (s_a_tdata),
      .s_a_tuser (s_a_tuser),
      .s_b_tvalid(s_b_tvalid),
      .s_b_tready(s_b_tready),
      .s_b_tdata (s_b_tdata),
      .s_b_tuser (s_b_tuser),
      .cfg       (cfg),
      .sym       (sym)
  );

endmodule
