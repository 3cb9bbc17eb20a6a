// Correction pass checks

module rsc_inner_pass_chk
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                pass_go,
    input logic                                pass_run,
    input logic                                phi_ready,
    input logic [STEPS-1:0]                    step_run,
    input logic [STEPS-1:0]                    write_valid,
    input logic [STEPS-1:0][S-1:0][LANE_W-1:0] write_bank,
    input logic [STEPS-1:0][S-1:0]             i2o_req,
    input logic [STEPS-1:0][S-1:0]             o2i_req
);

  // Count the lanes aimed at each bank of a port
  logic write_collision;
  logic every_lane_written;
  logic reads_together;

  always_comb begin
    write_collision = 1'b0;
    every_lane_written = 1'b1;
    reads_together = 1'b1;
    for (int k = 0; k < STEPS; k++) begin
      for (int i = 0; i < S; i++) begin
        for (int j = i + 1; j < S; j++) begin
          if (write_valid[k] && write_bank[k][i] == write_bank[k][j]) write_collision = 1'b1;
        end
      end
      if (write_valid[k] && !(&i2o_req[k])) every_lane_written = 1'b0;
      if (o2i_req[k] != (step_run[k] ? '1 : '0)) reads_together = 1'b0;
    end
  end

  // One write per bank and port per clock, every lane written
  a_pass_one_write_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !write_collision)
  else $error("two lanes of the correction pass write one E_i2o bank");

  a_pass_every_lane_written :
  assert property (@(posedge clk) disable iff (!rst_n) every_lane_written)
  else $error("a lane of the correction pass wrote nothing");

  // Each lane reads only its own bank, all in the same clock, the first step whenever the pass runs
  a_pass_reads_together :
  assert property (@(posedge clk) disable iff (!rst_n) reads_together && step_run[0] == pass_run);

  // The W-step map is complete before the chain hands the boundaries to the pass
  a_pass_after_map :
  assert property (@(posedge clk) disable iff (!rst_n) pass_go |-> phi_ready);

endmodule

bind rsc_inner_pass rsc_inner_pass_chk #(
    .S    (S),
    .STEPS(STEPS)
) u_inner_pass_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pass_go    (pass_go),
    .pass_run   (pass_run),
    .phi_ready  (phi_ready),
    .step_run   (step_run),
    .write_valid(write_valid),
    .write_bank (write_bank),
    .i2o_req    (i2o_req),
    .o2i_req    (o2i_req)
);
