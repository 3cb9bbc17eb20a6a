// Metric normalization checker

module rsc_metric_radix4_chk
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [M_MAX-1:0] active,
    input logic cost_valid,
    input logic acs_valid,

    input pm_t [M_MAX-1:0] survivor,
    input pm_t [M_MAX-1:0] next_metric,
    input pm_t mu,

    input pm_t [M_MAX-1:0] stored,
    input pm_t pending,
    input pm_t minimum,
    input pm_t [M_MAX-1:0] metric,

    input logic pair,
    input pm_t [M_MAX-1:0] first_survivor,
    input pm_t first_mu,
    input pm_t [M_MAX-1:0] intermediate,

    input logic [M_MAX-1:0][1:0][1:0][PM_W+1:0] path,
    input logic [M_MAX-1:0][1:0][1:0] below,
    input pm_t [M_MAX-1:0][1:0][1:0] value,
    input logic [M_MAX-1:0][PM_W+1:0] base
);

  typedef logic signed [PM_W+3:0] wide_t;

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

    if (STEPS > 1) begin : g_radix4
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
