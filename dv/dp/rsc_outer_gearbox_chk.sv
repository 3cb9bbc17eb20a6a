// Outer gearbox FIFO checks

module rsc_outer_gearbox_chk #(
    parameter  int unsigned STEPS   = 1,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned VALUES  = 2 * STEPS,
    localparam int unsigned VALUE_W = $clog2(VALUES + 1),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               kill,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] reserved,
    input logic [VALUE_W-1:0] push_count,
    input logic [VALUE_W-1:0] pop
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || start || kill)
      32'(count) + 32'(push_count) - 32'(pop) <= DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || start || kill) 32'(pop) <= 32'(count));

  // Values arrive only after their reservation
  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || start || kill)
      32'(push_count) <= 32'(reserved));

  a_push_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(push_count) <= VALUES);

endmodule

bind rsc_outer_gearbox rsc_outer_gearbox_chk #(
    .STEPS(STEPS),
    .DEPTH(DEPTH)
) u_outer_gearbox_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .kill      (kill),
    .count     (count),
    .reserved  (reserved),
    .push_count(push_count),
    .pop       (pop)
);
