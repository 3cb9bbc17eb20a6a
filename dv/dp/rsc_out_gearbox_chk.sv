// Outer result gearbox checks

module rsc_out_gearbox_chk (
    input logic clk,
    input logic rst_n,
    input logic done
);

  // The controller counts done as the end of a lane's half, so it must leave reset low
  a_done_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !done);

endmodule

bind rsc_out_gearbox rsc_out_gearbox_chk u_out_gearbox_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done)
);
