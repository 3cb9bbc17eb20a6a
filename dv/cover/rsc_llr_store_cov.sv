// LLR store cover points

module rsc_llr_store_cov
  import rsc_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ready,
    input logic       wr_en,
    input logic       wr_first,
    input logic       rec_push,
    input frame_rec_t rec
);

  logic between;
  logic waited;

  // Note a stall for a free buffer between two frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      between <= 1'b0;
      waited  <= 1'b0;
    end else begin
      if (rec_push && !rec.loss) begin
        between <= 1'b1;
        waited  <= 1'b0;
      end else if (wr_en && wr_first) begin
        between <= 1'b0;
      end else if (between && !ready) begin
        waited <= 1'b1;
      end
    end
  end

  // A marker held at the buffer swap
  c_marker_at_swap :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && wr_first && between && waited);

endmodule

bind rsc_llr_store rsc_llr_store_cov u_rsc_llr_store_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .ready   (frame.ready),
    .wr_en   (frame.wr_en),
    .wr_first(frame.wr_first),
    .rec_push(frame.rec_push),
    .rec     (frame.rec)
);
