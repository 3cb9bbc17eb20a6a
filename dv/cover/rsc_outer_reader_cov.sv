// Outer reader cover points

module rsc_outer_reader_cov
  import rsc_pkg::*;
#(
    parameter  int unsigned STEPS   = 1,
    localparam int unsigned LEFT_W  = W_W + 1,
    localparam int unsigned VALUE_W = $clog2(2 * STEPS + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               issue,
    input logic [ LEFT_W-1:0] row_left,
    input logic [VALUE_W-1:0] span,
    input logic [VALUE_W-1:0] covered,
    input logic [VALUE_W-1:0] count
);

  // A read cut short at a bank crossing, not at the end of the half
  if (STEPS > 1) begin : g_steps
    c_bank_crossing :
    cover property (@(posedge clk) disable iff (!rst_n)
      issue && LEFT_W'(covered) == row_left && covered < span && count == covered);
  end

endmodule

bind rsc_outer_reader rsc_outer_reader_cov #(
    .STEPS(STEPS)
) u_rsc_outer_reader_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .issue   (issue),
    .row_left(row_left),
    .span    (span),
    .covered (covered),
    .count   (count)
);
