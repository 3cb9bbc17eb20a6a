// Extrinsic array cover points

module rsc_ext_mem_cov
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    localparam int unsigned WORD_W = EXT_OFF_W - 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [STEPS-1:0][S-1:0]                 req,
    input logic [STEPS-1:0][S-1:0]                 we,
    input logic [STEPS-1:0][S-1:0][    WORD_W-1:0] addr,
    input logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] wmask
);

  if (STEPS > 1) begin : g_steps
    logic [S-1:0] merged;
    logic [S-1:0] both_lanes;

    // Find a bank written twice in one word, once from each step
    always_comb begin
      for (int b = 0; b < S; b++) begin
        merged[b] = req[0][b] && we[0][b] && req[1][b] && we[1][b] && addr[0][b] == addr[1][b];
        both_lanes[b] = merged[b] && (wmask[0][b] | wmask[1][b]) == '1;
      end
    end

    // Same-word writes of the two steps merged into one port A write, and with both lanes written
    c_merged_write :
    cover property (@(posedge clk) disable iff (!rst_n) |merged);
    c_merged_both_lanes :
    cover property (@(posedge clk) disable iff (!rst_n) |both_lanes);
  end

endmodule

bind rsc_ext_mem rsc_ext_mem_cov #(
    .S    (S),
    .STEPS(STEPS)
) u_rsc_ext_mem_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .we   (we),
    .addr (addr),
    .wmask(wmask)
);
