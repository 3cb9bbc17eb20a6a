// SISO output calculator

module rsc_output_calc
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,

    input siso_mode_e mode,
    input logic [SCALE_W-1:0] scale,

    input logic [STEPS-1:0] read_valid,
    input state_t [STEPS-1:0] read_state,
    input logic [STEPS-1:0][M_MAX-1:0] exit_hm,
    input logic [STEPS-1:0][M_MAX-1:0] exit_hc1,
    input logic [STEPS-1:0][M_MAX-1:0] exit_hc0,
    input rel_t [STEPS-1:0][M_MAX-1:0] exit_r0,
    input rel_t [STEPS-1:0][M_MAX-1:0] exit_r1,
    input logic [STEPS-1:0][SISO_TAG_W-1:0] read_tag,
    input llr_t [STEPS-1:0] read_prior_a,
    input llr_t [STEPS-1:0] read_prior_b,

    output logic [STEPS-1:0] out_valid,
    output logic [STEPS-1:0][SISO_TAG_W-1:0] out_tag,
    output logic [STEPS-1:0] out_hard_m,
    output logic [STEPS-1:0][1:0] out_hard_c,
    output llr_t [STEPS-1:0] out_ext_a,
    output llr_t [STEPS-1:0] out_ext_b
);

  // Give a reliability the sign of its hard decision
  function automatic soft_llr_t signed_reliability(logic hard, rel_t reliability);
    return hard ? -soft_llr_t'({1'b0, reliability}) : soft_llr_t'({1'b0, reliability});
  endfunction

  for (genvar s = 0; s < STEPS; s++) begin : g_result
    // Read the exit stage of the chosen state
    logic exit_valid;
    logic [SISO_TAG_W-1:0] exit_tag;
    logic exit_hm_bit;
    logic exit_hc1_bit;
    logic exit_hc0_bit;
    rel_t exit_r0_value;
    rel_t exit_r1_value;
    llr_t exit_prior_a;
    llr_t exit_prior_b;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        exit_valid <= 1'b0;
      end else begin
        exit_valid <= read_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid[s]) begin
        exit_tag <= read_tag[s];
        exit_hm_bit <= exit_hm[s][read_state[s]];
        exit_hc1_bit <= exit_hc1[s][read_state[s]];
        exit_hc0_bit <= exit_hc0[s][read_state[s]];
        exit_r0_value <= exit_r0[s][read_state[s]];
        exit_r1_value <= exit_r1[s][read_state[s]];
        exit_prior_a <= read_prior_a[s];
        exit_prior_b <= read_prior_b[s];
      end
    end

    // Form the extrinsics
    llr_t ext_a;
    llr_t ext_b;

    always_comb begin
      if (mode == MODE_OUTER) begin
        ext_a =
            scaled_extrinsic(signed_reliability(exit_hc1_bit, exit_r1_value), exit_prior_a, scale);
        ext_b =
            scaled_extrinsic(signed_reliability(exit_hc0_bit, exit_r0_value), exit_prior_b, scale);
      end else begin
        ext_a =
            scaled_extrinsic(signed_reliability(exit_hm_bit, exit_r0_value), exit_prior_a, scale);
        ext_b = '0;
      end
    end

    // Register the result
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[s] <= 1'b0;
      end else begin
        out_valid[s] <= exit_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (exit_valid) begin
        out_tag[s] <= exit_tag;
        out_hard_m[s] <= exit_hm_bit;
        out_hard_c[s] <= {exit_hc1_bit, exit_hc0_bit};
        out_ext_a[s] <= ext_a;
        out_ext_b[s] <= ext_b;
      end
    end
  end

endmodule
