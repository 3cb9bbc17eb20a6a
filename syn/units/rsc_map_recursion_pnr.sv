// Max-log-MAP recursion layout top

module rsc_map_recursion_pnr
  import rsc_pkg::*;
#(
    // Backward form, which also serves the acquisition
    parameter bit BACKWARD = 1'b1,
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic drop,

    // Configuration
    input siso_mode_e config_mode,
    input logic [NU_W-1:0] config_nu,
    input logic [M_MAX-1:0][1:0] config_lab_m,
    input logic [M_MAX-1:0][1:0][1:0] config_lab_c,

    // Steps
    input logic [STEPS-1:0] step_valid,
    input logic step_init,
    input map_start_e step_start,
    input llr_t [STEPS-1:0] step_llr_a,
    input llr_t [STEPS-1:0] step_llr_b,

    // Metrics and costs
    output logic [      STEPS-1:0]                             acs_valid,
    output logic [      STEPS-1:0][ MAP_LABELS-1:0][LLR_W-1:0] branch_cost,
    output pm_t  [      STEPS-1:0][      M_MAX-1:0]            read_metric,
    output logic [      STEPS-1:0][MAP_REACH_W-1:0]            read_reach,
    output pm_t  [      M_MAX-1:0]                             metric,
    output logic [MAP_REACH_W-1:0]                             reach
);

  rsc_map_recursion #(
      .BACKWARD(BACKWARD),
      .STEPS   (STEPS)
  ) u_recursion (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop        (drop),
      .config_mode (config_mode),
      .config_nu   (config_nu),
      .config_lab_m(config_lab_m),
      .config_lab_c(config_lab_c),
      .step_valid  (step_valid),
      .step_init   (step_init),
      .step_start  (step_start),
      .step_llr_a  (step_llr_a),
      .step_llr_b  (step_llr_b),
      .acs_valid   (acs_valid),
      .branch_cost (branch_cost),
      .read_metric (read_metric),
      .read_reach  (read_reach),
      .metric      (metric),
      .reach       (reach)
  );

endmodule
