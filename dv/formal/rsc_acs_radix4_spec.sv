// Two-step compare taken as two one-step compares

module rsc_acs_radix4_spec
  import rsc_pkg::*;
(
    input  pm_t  [1:0][      1:0]            metric,
    input  pm_t                              offset,
    input  pm_t                              mu_first,
    input  logic [1:0][      1:0][LLR_W-1:0] cost_first,
    input  logic [1:0][LLR_W-1:0]            cost_second,
    input  logic                             tie_second,
    output logic                             win_second,
    output pm_t                              survivor,
    output rel_t                             delta_second,
    output pm_t  [1:0]                       middle
);

  typedef logic [PM_W:0] sum_t;

  // Take the first step of both middle states in the one-step base, then the second step
  pm_t [1:0] candidate;
  pm_t gap;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      pm_t  best;
      sum_t sum;

      best = pm_t'(PM_MAX);
      for (int j = 0; j < 2; j++) begin
        pm_t first;

        sum   = sum_t'(metric[i][j] - offset) + sum_t'(cost_first[i][j]);
        first = sum[PM_W] ? pm_t'(PM_MAX) : sum[PM_W-1:0];
        if (first < best) best = first;
      end
      middle[i] = best - mu_first;
      sum = sum_t'(middle[i]) + sum_t'(cost_second[i]);
      candidate[i] = sum[PM_W] ? pm_t'(PM_MAX) : sum[PM_W-1:0];
    end

    if (candidate[0] == candidate[1]) begin
      win_second = tie_second;
    end else begin
      win_second = candidate[1] < candidate[0];
    end
    survivor = candidate[win_second];
    gap = win_second ? candidate[0] - candidate[1] : candidate[1] - candidate[0];
    delta_second = (gap > pm_t'(REL_MAX)) ? rel_t'(REL_MAX) : gap[REL_W-1:0];
  end

endmodule
