// Max-log-MAP recursion normalization checks

module rsc_map_recursion_fchk
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0] active,
    input logic [STEPS-1:0] acs_valid,
    input logic cost_init,
    input map_start_e cost_start,
    input logic [MAP_REACH_W-1:0] handover_reach,
    input logic [STEPS-1:0][M_MAX-1:0][1:0][PM_W:0] candidate_sum,
    input pm_t [STEPS-1:0][M_MAX-1:0] survivor,
    input pm_t [STEPS-1:0][M_MAX-1:0] next_metric,
    input pm_t [M_MAX-1:0] metric,
    input logic [MAP_REACH_W-1:0] reach,
    input pm_t [STEPS-1:0] mu
);

  localparam int unsigned BRANCH_MAX = 2 * LLR_MAX;
  localparam logic [MAP_REACH_W-1:0] REACH_ALL = MAP_REACH_W'(NU_MAX);

  typedef logic signed [PM_W+1:0] wide_t;

  // Count the steps since a start from state 0. Equal start metrics are settled at once, and a
  // handover continues the count of the recursion that acquired the metrics.
  logic [MAP_REACH_W-1:0] steps;
  logic [STEPS:0][MAP_REACH_W-1:0] steps_before;
  logic [MAP_REACH_W-1:0] settle;
  logic [PM_W:0] bound;
  logic [STEPS-1:0] settled_before;
  logic settled_after;

  always_comb begin
    steps_before[0] = steps;
    if (cost_init) begin
      unique case (cost_start)
        MAP_START_STATE0:   steps_before[0] = '0;
        MAP_START_HANDOVER: steps_before[0] = handover_reach;
        default:            steps_before[0] = REACH_ALL;
      endcase
    end
    for (int step = 0; step < STEPS; step++) begin
      steps_before[step+1] = steps_before[step];
      if (acs_valid[step] && steps_before[step] != REACH_ALL) begin
        steps_before[step+1] = steps_before[step] + MAP_REACH_W'(1);
      end
    end
  end

  assign settle = (nu < NU_W'(2)) ? MAP_REACH_W'(2) : MAP_REACH_W'(nu);
  assign bound = (PM_W + 1)'(BRANCH_MAX) * (PM_W + 1)'(settle);
  assign settled_after = steps >= settle;

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      settled_before[step] = steps_before[step] >= settle;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps <= '0;
    end else if (|acs_valid) begin
      steps <= steps_before[STEPS];
    end
  end

  logic acs_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acs_done <= 1'b0;
    end else begin
      acs_done <= |acs_valid;
    end
  end

  // Check the step count that the flags of the LLR stage are taken from
`ifdef FORMAL
  f_reach_count :
  assert property (@(posedge clk) !rst_n || !acs_done || reach == steps);
`else
  a_reach_count :
  assert property (@(posedge clk) disable iff (!rst_n) acs_done |-> reach == steps)
  else $error("reach %0d after %0d steps from a known state", reach, steps);
`endif

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    for (genvar q = 0; q < M_MAX; q++) begin : g_state
      logic difference_kept;
      logic no_borrow;
      logic exact_survivor;

      // Compare against state 0, which every trellis has
      assign difference_kept = wide_t'(next_metric[step][q]) - wide_t'(next_metric[step][0]) ==
          wide_t'(survivor[step][q]) - wide_t'(survivor[step][0]);
      assign no_borrow = survivor[step][q] >= mu[step];
      assign exact_survivor = !(candidate_sum[step][q][0][PM_W] && candidate_sum[step][q][1][PM_W]);

`ifdef FORMAL
      f_no_borrow :
      assert property (@(posedge clk) !rst_n || !acs_valid[step] || !active[q] || no_borrow);

      f_difference_kept :
      assert property (@(posedge clk) !rst_n || !acs_valid[step] || !active[q] || difference_kept);

      f_exact_survivor :
      assert property (@(posedge clk)
          !rst_n || !acs_valid[step] || !settled_before[step] || !active[q] || exact_survivor);
`else
      a_no_borrow :
      assert property (@(posedge clk) disable iff (!rst_n) acs_valid[step] && active[q] |-> no_borrow)
      else
        $error(
            "step %0d state %0d survivor %0d below the minimum %0d",
            step,
            q,
            survivor[step][q],
            mu[step]
        );

      a_difference_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          acs_valid[step] && active[q] |-> difference_kept)
      else $error("normalization changed the metric difference of step %0d state %0d", step, q);

      a_exact_survivor :
      assert property (@(posedge clk) disable iff (!rst_n)
          acs_valid[step] && settled_before[step] && active[q] |-> exact_survivor)
      else
        $error(
            "step %0d state %0d survivor saturated after %0d steps", step, q, steps_before[step]
        );
`endif
    end
  end

  for (genvar q = 0; q < M_MAX; q++) begin : g_state
    logic in_range;

    assign in_range = (PM_W + 1)'(metric[q]) <= bound;

`ifdef FORMAL
    f_metric_in_range :
    assert property (@(posedge clk)
        !rst_n || !acs_done || !settled_after || !active[q] || in_range);
`else
    a_metric_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        acs_done && settled_after && active[q] |-> in_range)
    else $error("state %0d metric %0d above %0d", q, metric[q], bound);
`endif
  end

endmodule

bind rsc_map_recursion rsc_map_recursion_fchk #(
    .STEPS(STEPS)
) u_map_recursion_fchk (
    .clk           (clk),
    .rst_n         (rst_n),
    .nu            (nu),
    .active        (active),
    .acs_valid     (acs_valid),
    .cost_init     (cost_init),
    .cost_start    (cost_start),
    .handover_reach(handover_reach),
    .candidate_sum (candidate_sum),
    .survivor      (survivor),
    .next_metric   (next_metric),
    .metric        (metric),
    .reach         (reach),
    .mu            (mu)
);
