// Inner schedule checks

module rsc_inner_sched_chk
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic       [S-1:0][STEPS-1:0] out_valid,
    input inner_tag_t [S-1:0][STEPS-1:0] out_tag
);

  // Find two results of one clock that take the same port of one bank
  logic write_collision;

  always_comb begin
    write_collision = 1'b0;
    for (int t = 0; t < S; t++) begin
      for (int r = 0; r < STEPS; r++) begin
        for (int u = 0; u < S; u++) begin
          for (int q = 0; q < STEPS; q++) begin
            if ((t < u || (t == u && r < q)) && out_valid[t][r] && out_valid[u][q] &&
                out_tag[t][r].spare[0] == out_tag[u][q].spare[0] &&
                out_tag[t][r].bank == out_tag[u][q].bank) begin
              write_collision = 1'b1;
            end
          end
        end
      end
    end
  end

  // Results of one step come from S different banks, so a collision would lose a write
  a_one_write_per_port_and_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !write_collision)
  else $error("two engine results of one clock take the same port of one extrinsic bank");

endmodule

bind rsc_inner_sched rsc_inner_sched_chk #(
    .S    (S),
    .STEPS(STEPS)
) u_inner_sched_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_tag  (out_tag)
);
