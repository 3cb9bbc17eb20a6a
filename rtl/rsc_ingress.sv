// Soft-symbol ingress

module rsc_ingress
  import rsc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             s_a_tvalid,
    output logic                             s_a_tready,
    input  logic                 [SYM_W-1:0] s_a_tdata,
    input  logic                 [      0:0] s_a_tuser,
    input  logic                             s_b_tvalid,
    output logic                             s_b_tready,
    input  logic                 [SYM_W-1:0] s_b_tdata,
    input  logic                 [      0:0] s_b_tuser,
           rsc_rx_cfg_if.ingress             cfg,
           rsc_rx_sym_if.ingress             sym
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                                      pair_ready;
  logic                                      pair_valid;
  logic                                      take;
  logic                                      pop;
  sym_t [NUM_CHANNELS-1:0]                   pair_in;
  sym_t [       DEPTH-1:0][NUM_CHANNELS-1:0] slot_sym;
  logic [     COUNT_W-1:0]                   count;
  logic                                      rd_ptr;
  logic                                      wr_ptr;
  logic                                      stalled;
  logic                                      stalled_q;

  // Take a pair when every enabled channel presents one
  assign pair_valid = (!cfg.ch_enable[CH_A] || s_a_tvalid) && (!cfg.ch_enable[CH_B] || s_b_tvalid);
  assign pair_ready = rst_n && cfg.rx_enable && cfg.rx_slot_valid && (|cfg.ch_enable) &&
      (count < COUNT_W'(DEPTH));
  assign s_a_tready = pair_ready && pair_valid;
  assign s_b_tready = pair_ready && pair_valid;
  assign take = pair_ready && pair_valid;

  // Zero erased symbols and disabled channels
  assign pair_in[CH_A] = (cfg.ch_enable[CH_A] && !s_a_tuser[0]) ? sym_t'(s_a_tdata) : '0;
  assign pair_in[CH_B] = (cfg.ch_enable[CH_B] && !s_b_tuser[0]) ? sym_t'(s_b_tdata) : '0;

  // Two-entry buffer keeps tready off the synchronizer enable path
  assign pop = (count != '0) && sym.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count  <= '0;
      rd_ptr <= 1'b0;
      wr_ptr <= 1'b0;
    end else begin
      count <= count + COUNT_W'(take) - COUNT_W'(pop);
      if (take) begin
        wr_ptr <= !wr_ptr;
      end
      if (pop) begin
        rd_ptr <= !rd_ptr;
      end
    end
  end

  // Store the pair
  always_ff @(posedge clk) begin
    if (take) begin
      slot_sym[wr_ptr] <= pair_in;
    end
  end

  // Present the oldest pair
  assign sym.step = pop;
  assign sym.sym  = slot_sym[rd_ptr];

  // Flag the start of store back-pressure
  assign stalled  = cfg.rx_enable && !sym.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= stalled;
    end
  end

  assign cfg.ev_overflow = stalled && !stalled_q;

endmodule
