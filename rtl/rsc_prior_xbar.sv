// Prior crossbar from E_o2i banks to lanes

module rsc_prior_xbar
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input  logic                         zero,
    input  logic                         lane,
    input  logic [S-1:0][    LANE_W-1:0] bank,
    input  logic [S-1:0][EXT_PAIR_W-1:0] rdata,
    output llr_t [S-1:0]                 prior
);

  // Select the bank of each lane, then the half of the pair
  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic [EXT_PAIR_W-1:0] pair;
      pair = rdata[bank[t]];
      if (zero) begin
        prior[t] = '0;
      end else if (lane) begin
        prior[t] = pair[EXT_PAIR_W-1-:LLR_W];
      end else begin
        prior[t] = pair[LLR_W-1:0];
      end
    end
  end

endmodule
