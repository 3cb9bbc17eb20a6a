// QPP generator checks

module rsc_qpp_gen_chk
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  load,
    input logic                                  advance,
    input logic                                  active,
    input logic [STEPS-1:0][  S-1:0][LANE_W-1:0] bank,
    input logic [STEPS-1:0][W_W-1:0]             offset,
    input logic [  W_W-1:0]                      w
);

  logic distinct;
  logic in_segment;

  always_comb begin
    distinct   = 1'b1;
    in_segment = 1'b1;
    for (int k = 0; k < STEPS; k++) begin
      in_segment &= offset[k] < w;
      for (int i = 0; i < S; i++) begin
        for (int j = i + 1; j < S; j++) begin
          if (bank[k][i] == bank[k][j]) begin
            distinct = 1'b0;
          end
        end
      end
    end
  end

  // Banks of one step never collide
  a_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> distinct);

  a_offset_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n) active && $past(
      load || advance
  ) |-> in_segment);

  // Immediate form of the same property for the formal flow
  always @(posedge clk) begin
    if (rst_n && active) begin
      a_banks_distinct_now : assert (distinct);
    end
  end

endmodule

bind rsc_qpp_gen rsc_qpp_gen_chk #(
    .S    (S),
    .STEPS(STEPS)
) u_qpp_gen_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .load   (load),
    .advance(advance),
    .active (active),
    .bank   (bank),
    .offset (offset),
    .w      (w)
);
