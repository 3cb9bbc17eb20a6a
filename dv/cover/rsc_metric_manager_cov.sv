// Metric manager cover points

module rsc_metric_manager_cov
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input siso_mode_e                        mode,
    input logic       [ NU_W-1:0]            nu,
    input logic       [STEPS-1:0]            xchg_step,
    input logic       [STEPS-1:0]            xchg_first,
    input rel_t       [STEPS-1:0][M_MAX-1:0] xchg_delta
);

  logic [STEPS-1:0] tie;

  // Find a state of the code whose two candidates are equal, per step
  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      tie[s] = 1'b0;
      for (int q = 0; q < M_MAX; q++) begin
        if (q < (1 << nu) && xchg_delta[s][q] == '0) tie[s] = 1'b1;
      end
    end
  end

  // Zero-difference tie after the first step of a window
  c_tie :
  cover property (@(posedge clk) disable iff (!rst_n) |(xchg_step & ~xchg_first & tie));

  // Tie at the first and at the second step of a pair, in both halves
  if (STEPS > 1) begin : g_steps
    logic pair;
    logic tie_first;
    logic tie_second;

    assign pair = xchg_step == '1;
    assign tie_first  = pair && !xchg_first[0] && tie[0];
    assign tie_second = pair && !xchg_first[1] && tie[1];

    c_tie_first_inner :
    cover property (@(posedge clk) disable iff (!rst_n) tie_first && mode == MODE_INNER);
    c_tie_first_outer :
    cover property (@(posedge clk) disable iff (!rst_n) tie_first && mode == MODE_OUTER);
    c_tie_second_inner :
    cover property (@(posedge clk) disable iff (!rst_n) tie_second && mode == MODE_INNER);
    c_tie_second_outer :
    cover property (@(posedge clk) disable iff (!rst_n) tie_second && mode == MODE_OUTER);
  end

endmodule

bind rsc_metric_manager rsc_metric_manager_cov #(
    .STEPS(STEPS)
) u_rsc_metric_manager_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .mode      (mode),
    .nu        (nu),
    .xchg_step (xchg_step),
    .xchg_first(xchg_first),
    .xchg_delta(xchg_delta)
);
