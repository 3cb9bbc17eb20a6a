// Inner half cover points

module rsc_inner_sched_cov
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic                         done,
    input logic [S-1:0]                 step_valid,
    input llr_t [S-1:0]                 step_b,
    input logic [S-1:0][SISO_TAG_W-1:0] step_tag
);

  logic       [S-1:0] owned_seen;
  logic       [S-1:0] all_erased;
  inner_tag_t [S-1:0] tag;

  assign tag = step_tag;

  // Follow the owned channel values of every segment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_seen <= '0;
      all_erased <= '1;
    end else if (start) begin
      owned_seen <= '0;
      all_erased <= '1;
    end else begin
      for (int t = 0; t < S; t++) begin
        if (step_valid[t] && tag[t].owned) begin
          owned_seen[t] <= 1'b1;
          if (step_b[t] != '0) all_erased[t] <= 1'b0;
        end
      end
    end
  end

  // A segment made entirely of erasures
  c_erased_segment :
  cover property (@(posedge clk) disable iff (!rst_n) done && |(owned_seen & all_erased));

endmodule

bind rsc_inner_sched rsc_inner_sched_cov #(
    .S(S)
) u_rsc_inner_sched_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .done      (done),
    .step_valid(step_valid),
    .step_b    (step_b),
    .step_tag  (step_tag)
);
