// SISO engine cover points

module rsc_siso_engine_cov
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic       [STEPS-1:0] in_valid,
    input siso_mode_e             mode,
    input rel_rule_e              rule,
    input logic       [ NU_W-1:0] nu
);

  logic step;

  assign step = |in_valid;

  // Both reliability rules
  c_rule_hagenauer :
  cover property (@(posedge clk) disable iff (!rst_n) step && rule == RULE_HAGENAUER);
  c_rule_battail :
  cover property (@(posedge clk) disable iff (!rst_n) step && rule == RULE_BATTAIL);

  // Every memory length for both codes
  c_inner_nu_1 :
  cover property (@(posedge clk) disable iff (!rst_n) step && mode == MODE_INNER && nu == NU_W'(1));
  c_inner_nu_2 :
  cover property (@(posedge clk) disable iff (!rst_n) step && mode == MODE_INNER && nu == NU_W'(2));
  c_inner_nu_3 :
  cover property (@(posedge clk) disable iff (!rst_n) step && mode == MODE_INNER && nu == NU_W'(3));
  c_inner_nu_4 :
  cover property (@(posedge clk) disable iff (!rst_n) step && mode == MODE_INNER && nu == NU_W'(4));
  c_outer_nu_1 :
  cover property (@(posedge clk) disable iff (!rst_n) step && mode == MODE_OUTER && nu == NU_W'(1));
  c_outer_nu_2 :
  cover property (@(posedge clk) disable iff (!rst_n) step && mode == MODE_OUTER && nu == NU_W'(2));
  c_outer_nu_3 :
  cover property (@(posedge clk) disable iff (!rst_n) step && mode == MODE_OUTER && nu == NU_W'(3));
  c_outer_nu_4 :
  cover property (@(posedge clk) disable iff (!rst_n) step && mode == MODE_OUTER && nu == NU_W'(4));

  // First-only, second-only and full clocks in both halves
  if (STEPS > 1) begin : g_steps
    c_first_only_inner :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b01 && mode == MODE_INNER);
    c_first_only_outer :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b01 && mode == MODE_OUTER);
    c_second_only_inner :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b10 && mode == MODE_INNER);
    c_full_inner :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b11 && mode == MODE_INNER);
    c_full_outer :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b11 && mode == MODE_OUTER);
  end

endmodule

bind rsc_siso_engine rsc_siso_engine_cov #(
    .STEPS(STEPS)
) u_rsc_siso_engine_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(siso.in_valid),
    .mode    (siso.mode),
    .rule    (siso.rule),
    .nu      (siso.trellis.nu)
);
