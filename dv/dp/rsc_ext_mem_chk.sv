// Extrinsic array checks

module rsc_ext_mem_chk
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

  // A same-word pair goes to port A as one write with both masks, so the two steps must write
  // different lanes or the first step's value is lost
  if (STEPS > 1) begin : g_merge
    for (genvar b = 0; b < S; b++) begin : g_bank
      logic pair;

      assign pair = req[0][b] && we[0][b] && req[1][b] && we[1][b] && addr[0][b] == addr[1][b];

      a_merged_lanes_apart :
      assert property (@(posedge clk) disable iff (!rst_n) pair |-> (wmask[0][b] & wmask[1][b]) == '0)
      else
        $error(
            "bank %0d word %0d written on both steps with masks %h and %h",
            b,
            addr[0][b],
            wmask[0][b],
            wmask[1][b]
        );
    end
  end

endmodule

bind rsc_ext_mem rsc_ext_mem_chk #(
    .S    (S),
    .STEPS(STEPS)
) u_ext_mem_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .we   (we),
    .addr (addr),
    .wmask(wmask)
);
