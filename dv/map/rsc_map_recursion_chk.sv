// Max-log-MAP recursion checker

module rsc_map_recursion_chk
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0] active,
    input logic acs_valid,
    input logic cost_init,
    input map_start_e cost_start,
    input logic [MAP_REACH_W-1:0] handover_reach,
    input logic [M_MAX-1:0][1:0][PM_W:0] candidate_sum,
    input pm_t [M_MAX-1:0] survivor,
    input pm_t [M_MAX-1:0] next_metric,
    input pm_t [M_MAX-1:0] metric,
    input logic [MAP_REACH_W-1:0] reach,
    input pm_t mu
);

  localparam int unsigned BRANCH_MAX = 2 * LLR_MAX;
  localparam logic [MAP_REACH_W-1:0] STEPS_MAX = MAP_REACH_W'(NU_MAX);

  typedef logic signed [PM_W+1:0] wide_t;

  // Count the steps since a start from state 0. Equal start metrics are settled at once, and a
  // handover continues the count of the recursion that acquired the metrics.
  logic [MAP_REACH_W-1:0] steps;
  logic [MAP_REACH_W-1:0] steps_before;
  logic [MAP_REACH_W-1:0] settle;
  logic settled_before;
  logic settled_after;

  always_comb begin
    steps_before = steps;
    if (cost_init) begin
      unique case (cost_start)
        MAP_START_STATE0:   steps_before = '0;
        MAP_START_HANDOVER: steps_before = handover_reach;
        default:            steps_before = STEPS_MAX;
      endcase
    end
  end

  assign settle = (nu < NU_W'(2)) ? MAP_REACH_W'(2) : MAP_REACH_W'(nu);
  assign settled_before = steps_before >= settle;
  assign settled_after = steps >= settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps <= '0;
    end else if (acs_valid) begin
      steps <= (steps_before == STEPS_MAX) ? STEPS_MAX : steps_before + MAP_REACH_W'(1);
    end
  end

  logic acs_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acs_done <= 1'b0;
    end else begin
      acs_done <= acs_valid;
    end
  end

  // Check the step count that the flags of the LLR stage are taken from
  a_reach_count :
  assert property (@(posedge clk) disable iff (!rst_n) acs_done |-> reach == steps)
  else $error("reach %0d after %0d steps from a known state", reach, steps);

  for (genvar q = 0; q < M_MAX; q++) begin : g_state
    // Check that normalization keeps every difference to state 0
    a_difference_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      acs_valid && active[q] |->
        wide_t'(survivor[q]) - wide_t'(survivor[0]) ==
        wide_t'(next_metric[q]) - wide_t'(next_metric[0]))
    else $error("normalization changed the metric difference of state %0d", q);

    a_no_borrow :
    assert property (@(posedge clk) disable iff (!rst_n)
      acs_valid && active[q] |-> survivor[q] >= mu)
    else $error("normalization borrowed at state %0d", q);

    // Check the settled bound and the survivor saturation
    a_metric_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      acs_done && settled_after && active[q] |-> 32'(metric[q]) <= BRANCH_MAX * 32'(settle))
    else $error("metric %0d of state %0d above the bound", metric[q], q);

    a_no_saturation :
    assert property (@(posedge clk) disable iff (!rst_n)
      acs_valid && settled_before && active[q] |->
        !(candidate_sum[q][0][PM_W] && candidate_sum[q][1][PM_W]))
    else $error("survivor of state %0d saturated", q);
  end

endmodule

bind rsc_map_recursion rsc_map_recursion_chk u_map_recursion_chk (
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
