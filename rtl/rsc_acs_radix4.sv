// Two-step add, compare, select

module rsc_acs_radix4
  import rsc_pkg::*;
(
    input pm_t [1:0][1:0] metric,
    input pm_t offset,
    input pm_t mu_first,
    input logic [1:0][1:0][LLR_W-1:0] cost_first,
    input logic [1:0][1:0][LLR_W:0] cost_sum,
    input logic [1:0][LLR_W-1:0] cost_second,
    input logic tie_second,
    output logic win_second,
    output pm_t survivor,
    output rel_t delta_second
);

  localparam int unsigned SUM_W = PM_W + 2;

  typedef logic [SUM_W-1:0] sum_t;

  // Form the limits of both clips. A stored metric is offset above the one-step base, so the
  // first clip acts at 255 + offset, and the second at 255 above both subtracted minima.
  sum_t base;
  sum_t limit;
  sum_t [1:0] ceiling;
  sum_t [1:0][1:0] limit_first;

  always_comb begin
    base  = sum_t'(offset) + sum_t'(mu_first);
    limit = sum_t'(PM_MAX) + base;
    for (int i = 0; i < 2; i++) begin
      ceiling[i] = sum_t'(PM_MAX) + sum_t'(offset) + sum_t'(cost_second[i]);
      for (int j = 0; j < 2; j++) begin
        limit_first[i][j] = sum_t'(PM_MAX) + sum_t'(offset) - sum_t'(cost_first[i][j]);
      end
    end
  end

  // Add both costs of each path, or take the ceiling where the first step clips
  sum_t [1:0][1:0] path;
  logic [1:0][1:0] below;
  pm_t  [1:0][1:0] value;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        path[i][j] = (sum_t'(metric[i][j]) >= limit_first[i][j]) ? ceiling[i]
                                                                 : sum_t'(metric[i][j]) + sum_t'(cost_sum[i][j]);
        below[i][j] = path[i][j] < limit;
        value[i][j] = below[i][j] ? pm_t'(path[i][j] - base) : pm_t'(PM_MAX);
      end
    end
  end

  // Compare the four paths pairwise. A path clipped by the second step is never smaller.
  function automatic logic less(int unsigned a, int unsigned b);
    return path[a>>1][a&1] < path[b>>1][b&1] && below[a>>1][a&1];
  endfunction

  // Select the survivor, the lower edge of the second step on a tie. The first step's tie
  // changes neither the survivor's value nor this decision, so only its own compare needs it.
  logic [1:0] pick;
  logic second_less;
  logic first_less;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      pick[i] = less(2 * i + 1, 2 * i);
    end
    second_less = (less(2, 0) && less(2, 1)) || (less(3, 0) && less(3, 1));
    first_less = (less(0, 2) && less(0, 3)) || (less(1, 2) && less(1, 3));
    win_second = second_less || (!first_less && tie_second);
    survivor = value[win_second][pick[win_second]];
  end

  // Saturate the second step's difference to a reliability
  pm_t [1:0] candidate;
  pm_t gap;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      candidate[i] = value[i][pick[i]];
    end
    gap = second_less ? candidate[0] - candidate[1] : candidate[1] - candidate[0];
    delta_second = (gap > pm_t'(REL_MAX)) ? rel_t'(REL_MAX) : gap[REL_W-1:0];
  end

endmodule
