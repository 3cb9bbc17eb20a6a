// Metric normalization checker

module rsc_metric_radix4_chk
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [M_MAX-1:0] active,
    input logic [STEPS-1:0] cost_step,
    input logic [STEPS-1:0] cost_start,
    input logic cost_valid,
    input logic acs_valid,
    input pm_t [M_MAX-1:0] survivor,
    input pm_t [M_MAX-1:0] next_metric,
    input pm_t mu,
    input pm_t [M_MAX-1:0] metric
);

  typedef logic signed [PM_W+3:0] wide_t;

  // Read the loop registers and the compare inside the manager by upward name. The bind can
  // connect only signals that exist at both step counts.
  pm_t [M_MAX-1:0] stored;
  pm_t pending;
  pm_t minimum;
  logic pair;
  pm_t [M_MAX-1:0] first_survivor;
  pm_t first_mu;
  pm_t [M_MAX-1:0] intermediate;
  logic [M_MAX-1:0][1:0][1:0][PM_W+1:0] path;
  logic [M_MAX-1:0][1:0][1:0] below;
  pm_t [M_MAX-1:0][1:0][1:0] value;
  logic [M_MAX-1:0][PM_W+1:0] base;

  if (STEPS == 1) begin : g_read_one_step
    assign stored = metric;
    assign pending = '0;
    assign minimum = g_radix2.tree_minimum;
    assign pair = 1'b0;
    assign first_survivor = '0;
    assign first_mu = '0;
    assign intermediate = '0;
    assign path = '0;
    assign below = '0;
    assign value = '0;
    assign base = '0;
  end else begin : g_read_two_steps
    assign stored = g_radix4.stored;
    assign pending = g_radix4.pending;
    assign minimum = g_radix4.minimum;
    assign pair = !g_radix4.loop_single;
    assign first_survivor = g_radix4.first_next;
    assign first_mu = g_radix4.loop_mu;
    assign intermediate = g_radix4.intermediate;
    for (genvar q = 0; q < M_MAX; q++) begin : g_state
      assign path[q]  = g_radix4.g_loop[q].u_acs.path;
      assign below[q] = g_radix4.g_loop[q].u_acs.below;
      assign value[q] = g_radix4.g_loop[q].u_acs.value;
      assign base[q]  = g_radix4.g_loop[q].u_acs.base;
    end
  end

  // Find the smallest stored metric
  pm_t stored_minimum;

  always_comb begin
    stored_minimum = pm_t'(PM_MAX);
    for (int q = 0; q < M_MAX; q++) begin
      if (active[q] && stored[q] < stored_minimum) stored_minimum = stored[q];
    end
  end

  // Check the minimum kept beside the loop against the register
  a_minimum_kept :
  assert property (@(posedge clk) disable iff (!rst_n) acs_valid |-> minimum == stored_minimum)
  else $error("kept minimum %0d, smallest stored metric %0d", minimum, stored_minimum);

  // Take no step of a clock whose valid is low, so the loop holds its metrics without a step
  // and takes its second step only when both steps of the clock are valid
  a_hold_without_step :
  assert property (@(posedge clk) disable iff (!rst_n) !cost_valid |=> $stable({stored, pending}))
  else $error("stored metrics moved on a clock without a valid step");

  if (STEPS > 1) begin : g_pair
    a_pair_with_both_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      cost_valid |-> pair == (cost_step == '1 && !cost_start[STEPS-1]))
    else $error("loop took %0d steps on a clock with steps %b valid", pair ? 2 : 1, cost_step);
  end

  for (genvar q = 0; q < M_MAX; q++) begin : g_state
    // Check the loop's subtraction against state 0
    a_loop_difference :
    assert property (@(posedge clk) disable iff (!rst_n)
      cost_valid && active[q] |->
        wide_t'(next_metric[q]) - wide_t'(next_metric[0]) == wide_t'(survivor[q]) - wide_t'(survivor[0]) &&
        survivor[q] >= mu)
    else $error("loop normalization changed the difference of state %0d", q);

    // Check the deferred subtraction of the stored metrics
    a_stored_difference :
    assert property (@(posedge clk) disable iff (!rst_n)
      acs_valid && active[q] |->
        wide_t'(metric[q]) - wide_t'(metric[0]) == wide_t'(stored[q]) - wide_t'(stored[0]) &&
        stored[q] >= pending)
    else $error("deferred normalization changed the difference of state %0d", q);

    if (STEPS > 1) begin : g_two_steps
      // Check the first step's subtraction beside the loop
      a_first_difference :
      assert property (@(posedge clk) disable iff (!rst_n)
        cost_valid && pair && active[q] |->
          wide_t'(intermediate[q]) - wide_t'(intermediate[0]) ==
            wide_t'(first_survivor[q]) - wide_t'(first_survivor[0]) &&
          first_survivor[q] >= first_mu)
      else $error("first step normalization changed the difference of state %0d", q);

      // Check that subtracting both minima before the second clip keeps every path difference
      for (genvar a = 0; a < 4; a++) begin : g_path
        a_path_borrow :
        assert property (@(posedge clk) disable iff (!rst_n)
          cost_valid && active[q] |-> path[q][a>>1][a&1] >= base[q])
        else $error("state %0d path %0d below the subtracted minima", q, a);

        for (genvar b = a + 1; b < 4; b++) begin : g_other
          a_path_difference :
          assert property (@(posedge clk) disable iff (!rst_n)
            cost_valid && active[q] && below[q][a>>1][a&1] && below[q][b>>1][b&1] |->
              wide_t'(value[q][a>>1][a&1]) - wide_t'(value[q][b>>1][b&1]) ==
                wide_t'(path[q][a>>1][a&1]) - wide_t'(path[q][b>>1][b&1]))
          else $error("state %0d paths %0d and %0d changed their difference", q, a, b);
        end
      end
    end
  end

endmodule

bind rsc_metric_manager rsc_metric_radix4_chk #(
    .STEPS(STEPS)
) u_metric_radix4_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .active     (active),
    .cost_step  (cost_step),
    .cost_start (cost_start),
    .cost_valid (cost_valid),
    .acs_valid  (acs_valid),
    .survivor   (survivor),
    .next_metric(next_metric),
    .mu         (mu),
    .metric     (metric)
);
