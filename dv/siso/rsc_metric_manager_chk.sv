// Metric manager checker

module rsc_metric_manager_chk
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0] active,
    input logic cost_valid,
    input logic cost_first,
    input logic acs_valid,
    input logic [M_MAX-1:0][1:0][PM_W:0] candidate_sum,
    input logic [M_MAX-1:0] next_win,
    input pm_t [M_MAX-1:0] survivor,
    input pm_t [M_MAX-1:0] next_metric,
    input pm_t [M_MAX-1:0] metric,
    input pm_t mu,
    input logic flush_step,
    input logic read_valid
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BRANCH_MAX = 2 * LLR_MAX;

  typedef logic signed [PM_W+1:0] wide_t;

  // Count the steps of the current window
  logic [COUNT_W-1:0] steps;
  logic [COUNT_W-1:0] settle;
  logic settled_before;
  logic settled_after;

  assign settle = (nu < NU_W'(2)) ? COUNT_W'(2) : COUNT_W'(nu);
  assign settled_before = !cost_first && steps >= settle;
  assign settled_after = steps >= settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps <= '0;
    end else if (cost_valid) begin
      if (cost_first) begin
        steps <= COUNT_W'(1);
      end else if (steps != '1) begin
        steps <= steps + COUNT_W'(1);
      end
    end
  end

  // Check that every read follows a step or a flush clock
  logic advanced_q;

  always_ff @(posedge clk) begin
    advanced_q <= acs_valid || flush_step;
  end

  a_read_after_step :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> advanced_q)
  else $error("read of the best state without a step or flush clock before it");

  for (genvar q = 0; q < M_MAX; q++) begin : g_state
    // Check that normalization keeps every difference to state 0
    a_difference_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      cost_valid && active[q] |->
        wide_t'(survivor[q]) - wide_t'(survivor[0]) ==
        wide_t'(next_metric[q]) - wide_t'(next_metric[0]))
    else $error("normalization changed the metric difference of state %0d", q);

    a_no_borrow :
    assert property (@(posedge clk) disable iff (!rst_n)
      cost_valid && active[q] |-> survivor[q] >= mu)
    else $error("normalization borrowed at state %0d", q);

    // Check the settled bound and the survivor saturation
    a_metric_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      acs_valid && settled_after && active[q] |-> 32'(metric[q]) <= BRANCH_MAX * 32'(settle))
    else $error("metric %0d of state %0d above the bound", metric[q], q);

    a_no_saturation :
    assert property (@(posedge clk) disable iff (!rst_n)
      cost_valid && settled_before && active[q] |-> !candidate_sum[q][next_win[q]][PM_W])
    else $error("survivor of state %0d saturated", q);
  end

endmodule

bind rsc_metric_manager rsc_metric_manager_chk u_metric_manager_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .nu           (nu),
    .active       (active),
    .cost_valid   (cost_valid),
    .cost_first   (cost_first),
    .acs_valid    (acs_valid),
    .candidate_sum(candidate_sum),
    .next_win     (next_win),
    .survivor     (survivor),
    .next_metric  (next_metric),
    .metric       (metric),
    .mu           (mu),
    .flush_step   (flush_step),
    .read_valid   (|read_valid)
);
