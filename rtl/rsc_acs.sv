// One-step add, compare, select

module rsc_acs
  import rsc_pkg::*;
(
    input pm_t [1:0] metric,
    input logic [1:0][LLR_W-1:0] cost,
    input logic tie_pred1,
    output pm_t [1:0] candidate,
    output logic win,
    output pm_t survivor,
    output rel_t delta
);

  logic [1:0][PM_W:0] sum;
  pm_t gap;

  // Add and clip each candidate
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      sum[j] = {1'b0, metric[j]} + (PM_W + 1)'(cost[j]);
      candidate[j] = sum[j][PM_W] ? pm_t'(PM_MAX) : sum[j][PM_W-1:0];
    end
  end

  // Select the survivor, the lower table row on a tie
  always_comb begin
    if (tie_pred1) begin
      win = !(candidate[0] < candidate[1]);
    end else begin
      win = candidate[1] < candidate[0];
    end
    survivor = win ? candidate[1] : candidate[0];
  end

  // Saturate the difference to a reliability
  always_comb begin
    gap = (candidate[0] < candidate[1]) ? candidate[1] - candidate[0] : candidate[0] - candidate[1];
    delta = (gap > pm_t'(REL_MAX)) ? rel_t'(REL_MAX) : gap[REL_W-1:0];
  end

endmodule
