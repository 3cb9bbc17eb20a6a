// Correction pass checks

module rsc_inner_pass_chk
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     pass_go,
    input logic                     pass_run,
    input logic                     phi_ready,
    input logic                     write_valid,
    input logic [S-1:0][LANE_W-1:0] write_bank,
    input logic [S-1:0]             i2o_req,
    input logic [S-1:0]             o2i_req
);

  // Count the lanes aimed at each bank
  logic write_collision;

  always_comb begin
    write_collision = 1'b0;
    for (int i = 0; i < S; i++) begin
      for (int j = i + 1; j < S; j++) begin
        if (write_bank[i] == write_bank[j]) write_collision = 1'b1;
      end
    end
  end

  // One write per bank per clock, every lane written
  a_pass_one_write_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !write_collision)
  else $error("two lanes of the correction pass write one E_i2o bank");

  a_pass_every_lane_written :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> &i2o_req)
  else $error("a lane of the correction pass wrote nothing");

  // Each lane reads only its own bank, all in the same clock
  a_pass_reads_together :
  assert property (@(posedge clk) disable iff (!rst_n) o2i_req == (pass_run ? '1 : '0));

  // The W-step map is complete before the chain hands the boundaries to the pass
  a_pass_after_map :
  assert property (@(posedge clk) disable iff (!rst_n) pass_go |-> phi_ready);

endmodule

bind rsc_inner_pass rsc_inner_pass_chk #(
    .S(S)
) u_inner_pass_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pass_go    (pass_go),
    .pass_run   (pass_run),
    .phi_ready  (phi_ready),
    .write_valid(write_valid),
    .write_bank (write_bank),
    .i2o_req    (i2o_req),
    .o2i_req    (o2i_req)
);
