// Encoder cover points

module rsc_encoder_cov
  import rsc_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    done,
    input status_e done_status
);

  // Parity error in the interleaver memory
  c_parity_interleaver :
  cover property (@(posedge clk) disable iff (!rst_n) done && done_status == ST_PARITY);

endmodule

bind rsc_encoder rsc_encoder_cov u_rsc_encoder_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .done       (job.done),
    .done_status(job.done_status)
);
