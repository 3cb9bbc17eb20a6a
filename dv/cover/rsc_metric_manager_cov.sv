// Metric manager cover points

module rsc_metric_manager_cov
  import rsc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [ NU_W-1:0] nu,
    input logic             xchg_step,
    input logic             xchg_first,
    input rel_t [M_MAX-1:0] xchg_delta
);

  logic tie;

  // Find a state of the code whose two candidates are equal
  always_comb begin
    tie = 1'b0;
    for (int q = 0; q < M_MAX; q++) begin
      if (q < (1 << nu) && xchg_delta[q] == '0) tie = 1'b1;
    end
  end

  // Zero-difference tie after the first step of a window
  c_tie :
  cover property (@(posedge clk) disable iff (!rst_n) xchg_step && !xchg_first && tie);

endmodule

bind rsc_metric_manager rsc_metric_manager_cov u_rsc_metric_manager_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .nu        (nu),
    .xchg_step (xchg_step),
    .xchg_first(xchg_first),
    .xchg_delta(xchg_delta)
);
