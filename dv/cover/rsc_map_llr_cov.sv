// Max-log-MAP LLR stage cover points

module rsc_map_llr_cov
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic llr_valid,
    input logic [2:0][MAP_LLR_W-1:0] llr
);

  // Zero-difference LLR of any bit, decided as 0
  c_llr_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
    llr_valid && (llr[0] == '0 || llr[1] == '0 || llr[2] == '0));

endmodule

bind rsc_map_llr rsc_map_llr_cov u_rsc_map_llr_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .llr_valid(stage_valid[3]),
    .llr      (llr)
);
