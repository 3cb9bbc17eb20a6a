// Two-step compare formal harness

module rsc_acs_radix4_fh
  import rsc_pkg::*;
(
    input logic                             clk,
    input pm_t  [1:0][      1:0]            metric,
    input pm_t                              offset,
    input pm_t                              mu_first,
    input logic [1:0][      1:0][LLR_W-1:0] cost_first,
    input logic [1:0][LLR_W-1:0]            cost_second,
    input logic                             tie_second
);

  // Form every pair cost as the manager does, one clock earlier
  logic [1:0][1:0][LLR_W:0] cost_sum;
  logic usable;

  always_comb begin
    usable = 1'b1;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        cost_sum[i][j] = (LLR_W + 1)'(cost_first[i][j]) + (LLR_W + 1)'(cost_second[i]);
        usable &= {1'b0, metric[i][j]} >= {1'b0, offset} + {1'b0, mu_first};
      end
    end
  end

  logic win;
  pm_t  value;
  rel_t delta;

  rsc_acs_radix4 u_acs (
      .metric      (metric),
      .offset      (offset),
      .mu_first    (mu_first),
      .cost_first  (cost_first),
      .cost_sum    (cost_sum),
      .cost_second (cost_second),
      .tie_second  (tie_second),
      .win_second  (win),
      .survivor    (value),
      .delta_second(delta)
  );

  logic single_win;
  pm_t single_value;
  rel_t single_delta;
  pm_t [1:0] unused_middle;

  rsc_acs_radix4_spec u_spec (
      .metric      (metric),
      .offset      (offset),
      .mu_first    (mu_first),
      .cost_first  (cost_first),
      .cost_second (cost_second),
      .tie_second  (tie_second),
      .win_second  (single_win),
      .survivor    (single_value),
      .delta_second(single_delta),
      .middle      (unused_middle)
  );

  // Compare with the two single steps wherever no source lies below the subtracted minima
  f_compare_win :
  assert property (@(posedge clk) !usable || win == single_win);

  f_compare_survivor :
  assert property (@(posedge clk) !usable || value == single_value);

  f_compare_delta :
  assert property (@(posedge clk) !usable || delta == single_delta);

endmodule
