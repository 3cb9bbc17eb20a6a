// SISO engine cover points

module rsc_siso_engine_cov
  import rsc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input siso_mode_e            mode,
    input rel_rule_e             rule,
    input logic       [NU_W-1:0] nu
);

  // Both reliability rules
  c_rule_hagenauer :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rule == RULE_HAGENAUER);
  c_rule_battail :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rule == RULE_BATTAIL);

  // Every memory length for both codes
  c_inner_nu_1 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && mode == MODE_INNER && nu == NU_W'(1));
  c_inner_nu_2 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && mode == MODE_INNER && nu == NU_W'(2));
  c_inner_nu_3 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && mode == MODE_INNER && nu == NU_W'(3));
  c_inner_nu_4 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && mode == MODE_INNER && nu == NU_W'(4));
  c_outer_nu_1 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && mode == MODE_OUTER && nu == NU_W'(1));
  c_outer_nu_2 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && mode == MODE_OUTER && nu == NU_W'(2));
  c_outer_nu_3 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && mode == MODE_OUTER && nu == NU_W'(3));
  c_outer_nu_4 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && mode == MODE_OUTER && nu == NU_W'(4));

endmodule

bind rsc_siso_engine rsc_siso_engine_cov u_rsc_siso_engine_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(siso.in_valid),
    .mode    (siso.mode),
    .rule    (siso.rule),
    .nu      (siso.trellis.nu)
);
