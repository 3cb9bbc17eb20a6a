// Reliability update layout top

module rsc_rtu_pnr
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1,
    // Stages per row, an eighth of the engine's
    parameter int unsigned DEPTH = 4
) (
    input logic clk,

    // Configuration
    input siso_mode_e            mode,
    input rel_rule_e             rule,
    input logic       [NU_W-1:0] nu,

    // Exchange step
    input logic [STEPS-1:0] xchg_valid,
    input logic [STEPS*M_MAX-1:0] xchg_win,
    input logic [STEPS*M_MAX*REL_W-1:0] xchg_delta,
    input logic [STEPS*M_MAX*DEPTH-1:0] differ_r0,
    input logic [STEPS*M_MAX*DEPTH-1:0] differ_r1,

    // Oldest stage after each update
    output logic [STEPS*M_MAX*REL_W-1:0] exit_r0,
    output logic [STEPS*M_MAX*REL_W-1:0] exit_r1
);

  rsc_rtu #(
      .STEPS(STEPS),
      .DEPTH(DEPTH)
  ) u_rtu (
      .clk       (clk),
      .mode      (mode),
      .rule      (rule),
      .nu        (nu),
      .xchg_valid(xchg_valid),
      .xchg_win  (xchg_win),
      .xchg_delta(xchg_delta),
      .differ_r0 (differ_r0),
      .differ_r1 (differ_r1),
      .exit_r0   (exit_r0),
      .exit_r1   (exit_r1)
  );

endmodule
