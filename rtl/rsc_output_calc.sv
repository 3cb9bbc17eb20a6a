// SISO output calculator

module rsc_output_calc
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1,
    localparam int unsigned POSITION_W = (STEPS > 1) ? $clog2(STEPS) : 1
) (
    input logic clk,
    input logic rst_n,

    input siso_mode_e mode,
    input logic [SCALE_W-1:0] scale,

    input logic [STEPS-1:0] read_valid,
    input logic [STEPS-1:0] read_early,
    input logic [STEPS-1:0][POSITION_W-1:0] read_position,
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

  typedef struct packed {
    logic [SISO_TAG_W-1:0] tag;
    logic hard_m;
    logic [1:0] hard_c;
    llr_t ext_a;
    llr_t ext_b;
  } result_t;

  // Give a reliability the sign of its hard decision
  function automatic soft_llr_t signed_reliability(logic hard, rel_t reliability);
    return hard ? -soft_llr_t'({1'b0, reliability}) : soft_llr_t'({1'b0, reliability});
  endfunction

  logic [STEPS-1:0] exit_valid;
  logic [STEPS-1:0] exit_early;
  logic [STEPS-1:0][POSITION_W-1:0] exit_position;
  result_t [STEPS-1:0] exit_result;

  for (genvar s = 0; s < STEPS; s++) begin : g_result
    // Read the exit stage of the chosen state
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
        exit_valid[s] <= 1'b0;
      end else begin
        exit_valid[s] <= read_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid[s]) begin
        exit_early[s] <= read_early[s];
        exit_position[s] <= read_position[s];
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

    assign exit_result[s] = '{
            tag: exit_tag,
            hard_m: exit_hm_bit,
            hard_c: {exit_hc1_bit, exit_hc0_bit},
            ext_a: ext_a,
            ext_b: ext_b
        };
  end

  // Place the results in step order behind those held from the clock before. An early result and
  // every result after it wait a clock. Two results fill both positions and a lone one takes its
  // step's position, so an on-time result leaves in the position its step came in. A held result
  // is due in the next clock, so no more than STEPS results ever wait.
  logic [STEPS-1:0] held_valid;
  logic [STEPS-1:0][POSITION_W-1:0] held_position;
  result_t [STEPS-1:0] held_result;
  logic [STEPS-1:0] hold_valid;
  logic [STEPS-1:0][POSITION_W-1:0] hold_position;
  result_t [STEPS-1:0] hold_result;
  logic [STEPS-1:0] place_valid;
  result_t [STEPS-1:0] place_result;

  always_comb begin
    int taken;
    int waiting;
    logic blocked;
    logic [POSITION_W-1:0] lone_position;
    result_t [STEPS-1:0] pick;

    taken = 0;
    waiting = 0;
    blocked = 1'b0;
    lone_position = '0;
    pick = '0;
    hold_valid = '0;
    hold_position = '0;
    hold_result = '0;

    // Take the due results in order
    for (int i = 0; i < 2 * STEPS; i++) begin
      logic candidate_valid;
      logic candidate_due;
      logic [POSITION_W-1:0] candidate_position;
      result_t candidate;
      if (i < STEPS) begin
        candidate_valid = held_valid[i];
        candidate_due = 1'b1;
        candidate_position = held_position[i];
        candidate = held_result[i];
      end else begin
        candidate_valid = exit_valid[i-STEPS];
        candidate_due = !exit_early[i-STEPS];
        candidate_position = exit_position[i-STEPS];
        candidate = exit_result[i-STEPS];
      end
      if (candidate_valid) begin
        if (!blocked && candidate_due && taken < STEPS) begin
          if (taken == 0) begin
            lone_position = candidate_position;
          end
          pick[taken] = candidate;
          taken++;
        end else begin
          blocked = 1'b1;
          if (waiting < STEPS) begin
            hold_valid[waiting] = 1'b1;
            hold_position[waiting] = candidate_position;
            hold_result[waiting] = candidate;
          end
          waiting++;
        end
      end
    end

    // Put them in their positions
    for (int p = 0; p < STEPS; p++) begin
      place_valid[p]  = taken == STEPS || (taken == 1 && lone_position == POSITION_W'(p));
      place_result[p] = (taken == STEPS) ? pick[p] : pick[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      held_valid <= hold_valid;
    end
  end

  always_ff @(posedge clk) begin
    held_position <= hold_position;
    held_result   <= hold_result;
  end

  // Register the result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      out_valid <= place_valid;
    end
  end

  for (genvar s = 0; s < STEPS; s++) begin : g_out
    always_ff @(posedge clk) begin
      if (place_valid[s]) begin
        out_tag[s] <= place_result[s].tag;
        out_hard_m[s] <= place_result[s].hard_m;
        out_hard_c[s] <= place_result[s].hard_c;
        out_ext_a[s] <= place_result[s].ext_a;
        out_ext_b[s] <= place_result[s].ext_b;
      end
    end
  end

endmodule
