// Max-log-MAP LLR stage layout top

module rsc_map_llr_pnr
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic drop,

    // Configuration
    input siso_mode_e                         mode,
    input logic       [SCALE_W-1:0]           scale,
    input logic       [   NU_W-1:0]           nu,
    input logic       [  M_MAX-1:0][1:0]      lab_m,
    input logic       [  M_MAX-1:0][1:0][1:0] lab_c,

    // Backward step with its forward metrics
    input logic                                    step_valid,
    input logic       [ SISO_TAG_W-1:0]            step_tag,
    input llr_t                                    step_prior_a,
    input llr_t                                    step_prior_b,
    input logic       [ MAP_LABELS-1:0][LLR_W-1:0] step_cost,
    input map_alpha_t                              step_alpha,
    input pm_t        [      M_MAX-1:0]            step_beta,
    input logic       [MAP_REACH_W-1:0]            step_beta_reach,

    // Decided step
    output logic        result_valid,
    output map_result_t result
);

  rsc_map_llr u_llr (
      .clk            (clk),
      .rst_n          (rst_n),
      .drop           (drop),
      .mode           (mode),
      .scale          (scale),
      .nu             (nu),
      .lab_m          (lab_m),
      .lab_c          (lab_c),
      .step_valid     (step_valid),
      .step_tag       (step_tag),
      .step_prior_a   (step_prior_a),
      .step_prior_b   (step_prior_b),
      .step_cost      (step_cost),
      .step_alpha     (step_alpha),
      .step_beta      (step_beta),
      .step_beta_reach(step_beta_reach),
      .result_valid   (result_valid),
      .result         (result)
  );

endmodule
