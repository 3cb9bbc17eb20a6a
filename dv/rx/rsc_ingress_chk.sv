// Ingress stream checker

module rsc_ingress_chk
  import rsc_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_a_tvalid,
    input logic                    s_a_tready,
    input logic [       SYM_W-1:0] s_a_tdata,
    input logic [             0:0] s_a_tuser,
    input logic                    s_b_tvalid,
    input logic                    s_b_tready,
    input logic [       SYM_W-1:0] s_b_tdata,
    input logic [             0:0] s_b_tuser,
    input logic [NUM_CHANNELS-1:0] ch_enable,
    input logic [             1:0] count,
    input logic                    take,
    input logic                    pop
);

  // Sources hold a presented symbol until it is taken
  a_hold_a :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_a_tvalid && !s_a_tready |=> s_a_tvalid && $stable(
      s_a_tdata
  ) && $stable(
      s_a_tuser
  ));
  a_hold_b :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_b_tvalid && !s_b_tready |=> s_b_tvalid && $stable(
      s_b_tdata
  ) && $stable(
      s_b_tuser
  ));

  // Nothing is taken in reset
  a_reset_a :
  assert property (@(posedge clk) !rst_n |-> !s_a_tready);
  a_reset_b :
  assert property (@(posedge clk) !rst_n |-> !s_b_tready);

  // Both channels share one tready and move as a pair
  a_common :
  assert property (@(posedge clk) s_a_tready == s_b_tready);
  a_pair :
  assert property (@(posedge clk)
    s_a_tready |-> (!ch_enable[CH_A] || s_a_tvalid) && (!ch_enable[CH_B] || s_b_tvalid));

  // Pair buffer never overflows or underflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> count < 2'd2);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

endmodule

bind rsc_ingress rsc_ingress_chk u_ingress_chk (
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
    .ch_enable (cfg.ch_enable),
    .count     (count),
    .take      (take),
    .pop       (pop)
);
