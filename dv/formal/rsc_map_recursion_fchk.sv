// Max-log-MAP recursion normalization checks

module rsc_map_recursion_fchk
  import rsc_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0] active,
    input logic [STEPS-1:0] acs_valid,
    input logic cost_init,
    input map_start_e cost_start,
    input logic [M_MAX-1:0][1:0][1:0] branch_label,
    input logic [STEPS-1:0][MAP_LABELS-1:0][LLR_W-1:0] branch_cost,
    input pm_t [STEPS-1:0][M_MAX-1:0] survivor,
    input pm_t [STEPS-1:0][M_MAX-1:0] next_metric,
    input pm_t [M_MAX-1:0] metric,
    input logic [MAP_REACH_W-1:0] reach,
    input pm_t [STEPS-1:0] mu
);

  localparam int unsigned BRANCH_MAX = 2 * LLR_MAX;
  localparam logic [MAP_REACH_W-1:0] REACH_ALL = MAP_REACH_W'(NU_MAX);

  typedef logic signed [PM_W+1:0] wide_t;
  typedef logic [PM_W:0] sum_t;

  // Count the steps since a start from state 0. Equal start metrics are settled at once, and a
  // start from the acquired metrics continues the count of the acquisition.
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
        MAP_START_HANDOVER: steps_before[0] = steps;
        default:            steps_before[0] = REACH_ALL;
      endcase
    end
    for (int step = 0; step < STEPS; step++) begin
      steps_before[step+1] = steps_before[step];
      if (acs_valid[step] && steps_before[step] != REACH_ALL) begin
        steps_before[step+1] = steps_before[step] + MAP_REACH_W'(1);
      end
      settled_before[step] = steps_before[step] >= settle;
    end
  end

  assign settle = (nu < NU_W'(2)) ? MAP_REACH_W'(2) : MAP_REACH_W'(nu);
  assign bound = (PM_W + 1)'(BRANCH_MAX) * (PM_W + 1)'(settle);
  assign settled_after = steps >= settle;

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

  // Take the clock's valid steps one at a time, each with its own clip and minimum, as the
  // Decoding algorithm defines them
  function automatic int unsigned edge_source(int unsigned q, int unsigned j, int unsigned memory);
    if (BACKWARD) begin
      return ((q << 1) | j) & ((1 << memory) - 1);
    end
    return (q >> 1) | (j << (memory - 1));
  endfunction

  pm_t [STEPS:0][M_MAX-1:0] single_metric;
  sum_t [STEPS-1:0][M_MAX-1:0][1:0] single_sum;

  always_comb begin
    pm_t minimum;

    // Start from the start set of an initial step or from the stored metrics
    single_metric[0] = metric;
    if (cost_init) begin
      for (int q = 0; q < M_MAX; q++) begin
        unique case (cost_start)
          MAP_START_STATE0:   single_metric[0][q] = (q == 0) ? '0 : pm_t'(PM_MAX);
          MAP_START_HANDOVER: single_metric[0][q] = metric[q];
          default:            single_metric[0][q] = '0;
        endcase
      end
    end
    minimum = '0;
    if (!cost_init) begin
      minimum = pm_t'(PM_MAX);
      for (int q = 0; q < M_MAX; q++) begin
        if (active[q] && metric[q] < minimum) begin
          minimum = metric[q];
        end
      end
    end
    for (int step = 0; step < STEPS; step++) begin
      single_metric[step+1] = single_metric[step];
      single_sum[step] = '0;
      if (acs_valid[step]) begin
        pm_t next_minimum;

        next_minimum = pm_t'(PM_MAX);
        for (int q = 0; q < M_MAX; q++) begin
          if (active[q]) begin
            pm_t best;

            best = pm_t'(PM_MAX);
            for (int j = 0; j < 2; j++) begin
              single_sum[step][q][j] = sum_t'(single_metric[step][edge_source(q, j, int'(nu))]) +
                  sum_t'(branch_cost[step][branch_label[q][j]]);
              if (single_sum[step][q][j] < sum_t'(best)) begin
                best = single_sum[step][q][j][PM_W-1:0];
              end
            end
            single_metric[step+1][q] = best - minimum;
            if (single_metric[step+1][q] < next_minimum) begin
              next_minimum = single_metric[step+1][q];
            end
          end
        end
        minimum = next_minimum;
      end
    end
  end

  pm_t [M_MAX-1:0] single_result;

  always_ff @(posedge clk) begin
    single_result <= single_metric[STEPS];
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

  // Check the minimum subtraction of each step: step 0 is the first valid step alone, step 1 the
  // two steps of the radix-4 loop
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    logic taken;

    assign taken = (step == 0) ? |acs_valid : &acs_valid;

    for (genvar q = 0; q < M_MAX; q++) begin : g_state
      logic difference_kept;
      logic no_borrow;
      logic exact_survivor;

      // Compare against state 0, which every trellis has
      assign difference_kept = wide_t'(next_metric[step][q]) - wide_t'(next_metric[step][0]) ==
          wide_t'(survivor[step][q]) - wide_t'(survivor[step][0]);
      assign no_borrow = survivor[step][q] >= mu[step];
      assign exact_survivor = !(single_sum[step][q][0][PM_W] && single_sum[step][q][1][PM_W]);

`ifdef FORMAL
      f_no_borrow :
      assert property (@(posedge clk) !rst_n || !taken || !active[q] || no_borrow);

      f_difference_kept :
      assert property (@(posedge clk) !rst_n || !taken || !active[q] || difference_kept);

      f_exact_survivor :
      assert property (@(posedge clk)
          !rst_n || !acs_valid[step] || !settled_before[step] || !active[q] || exact_survivor);
`else
      a_no_borrow :
      assert property (@(posedge clk) disable iff (!rst_n) taken && active[q] |-> no_borrow)
      else
        $error(
            "step %0d state %0d survivor %0d below the minimum %0d",
            step,
            q,
            survivor[step][q],
            mu[step]
        );

      a_difference_kept :
      assert property (@(posedge clk) disable iff (!rst_n) taken && active[q] |-> difference_kept)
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
    logic single_match;

    assign in_range = (PM_W + 1)'(metric[q]) <= bound;
    assign single_match = metric[q] == single_result[q];

`ifdef FORMAL
    f_metric_in_range :
    assert property (@(posedge clk)
        !rst_n || !acs_done || !settled_after || !active[q] || in_range);

    f_single_steps :
    assert property (@(posedge clk) !rst_n || !acs_done || !active[q] || single_match);
`else
    a_metric_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        acs_done && settled_after && active[q] |-> in_range)
    else $error("state %0d metric %0d above %0d", q, metric[q], bound);

    a_single_steps :
    assert property (@(posedge clk) disable iff (!rst_n) acs_done && active[q] |-> single_match)
    else
      $error("state %0d metric %0d, %0d after one step at a time", q, metric[q], single_result[q]);
`endif
  end

endmodule

bind rsc_map_recursion rsc_map_recursion_fchk #(
    .BACKWARD(BACKWARD),
    .STEPS   (STEPS)
) u_map_recursion_fchk (
    .clk         (clk),
    .rst_n       (rst_n),
    .nu          (nu),
    .active      (active),
    .acs_valid   (acs_valid),
    .cost_init   (cost_init),
    .cost_start  (cost_start),
    .branch_label(branch_label),
    .branch_cost (branch_cost),
    .survivor    (survivor),
    .next_metric (next_metric),
    .metric      (metric),
    .reach       (reach),
    .mu          (mu)
);
