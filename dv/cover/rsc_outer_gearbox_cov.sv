// Outer gearbox cover points

module rsc_outer_gearbox_cov
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [STEPS-1:0] step_valid,
    input logic [STEPS-1:0] step_first,
    input logic [STEPS-1:0] step_known,
    input logic [STEPS-1:0] step_end
);

  if (STEPS > 1) begin : g_steps
    logic odd_before;
    logic odd_now;
    logic ended;

    // Count the steps of the stream modulo two
    assign odd_now = ((|(step_valid & step_first)) ? 1'b0 : odd_before) ^ (^step_valid);
    assign ended   = |(step_valid & step_end);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        odd_before <= 1'b0;
      end else if (|step_valid) begin
        odd_before <= odd_now;
      end
    end

    // A first step alone in mid-stream, because the values of the second have not arrived
    c_bubble_single :
    cover property (@(posedge clk) disable iff (!rst_n) step_valid == 2'b01 && !step_end[0]);

    // Stream end on either step of a clock, and a stream of odd length
    c_end_first :
    cover property (@(posedge clk) disable iff (!rst_n) step_valid == 2'b01 && step_end[0]);
    c_end_second :
    cover property (@(posedge clk) disable iff (!rst_n) step_valid[1] && step_end[1]);
    c_odd_stream :
    cover property (@(posedge clk) disable iff (!rst_n) ended && odd_now);

    // Known start on the first step
    c_known_start_first :
    cover property (@(posedge clk) disable iff (!rst_n) step_valid[0] && step_known[0]);
  end

endmodule

bind rsc_outer_gearbox rsc_outer_gearbox_cov #(
    .STEPS(STEPS)
) u_rsc_outer_gearbox_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .step_valid(step_valid),
    .step_first(step_first),
    .step_known(step_known),
    .step_end  (step_end)
);
