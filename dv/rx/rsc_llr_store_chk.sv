// LLR store checker

module rsc_llr_store_chk
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_LARGE,
    parameter int unsigned STEPS = 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         wr_en,
    input logic                                         wr_first,
    input logic                                         rec_push,
    input logic                                         push_loss,
    input logic                                         rec_valid,
    input logic                                         rec_pop,
    input logic                                         head_loss,
    input logic [                   STEPS-1:0]          rd_en,
    input logic [                   STEPS-1:0][W_W-1:0] rd_offset,
    input logic [                   STEPS-1:0]          rd_valid,
    input logic                                         wr_buf,
    input logic                                         rd_buf,
    input logic                                         open,
    input logic [                     W_W-1:0]          wr_offset,
    input logic [             $clog2(S+1)-1:0]          wr_bank,
    input logic [                         1:0]          full,
    input logic [                     W_W-1:0]          rd_w,
    input logic [$clog2(REC_FIFO_DEPTH+1)-1:0]          count
);

  // Record queue never overflows or underflows
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_push |-> (32'(count) < REC_FIFO_DEPTH) || (rec_pop && rec_valid));
  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> rec_valid);

  // The writer owns one free buffer, the reader the head frame's full one
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !full[wr_buf]);
  a_first_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && wr_first |-> !open);
  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && !wr_first |-> open);
  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push && !push_loss |-> open);
  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en != '0 |-> rec_valid && !head_loss && full[rd_buf]);

  // The write takes port A of one bank in its buffer and each read one port of every bank in
  // the other, so no port of a bank sees two accesses in a clock
  a_never_shared :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en != '0 && wr_en |-> rd_buf != wr_buf);

  for (genvar p = 0; p < STEPS; p++) begin : g_port
    // Reads stay inside the symbols the frame wrote
    a_read_inside :
    assert property (@(posedge clk) disable iff (!rst_n) rd_en[p] |-> rd_offset[p] < rd_w);

    // Read data leaves the store two clocks after the request
    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[p] == $past(rd_en[p], 2));
  end

  // Track every symbol written since its buffer's frame started
  localparam int unsigned W_MAX = N_MAX / S;

  bit               written [2][S][W_MAX];
  logic [STEPS-1:0] read_ok;

  always @(posedge clk) begin
    if (wr_en && wr_first) begin
      for (int t = 0; t < S; t++) begin
        for (int j = 0; j < W_MAX; j++) begin
          written[wr_buf][t][j] <= 1'b0;
        end
      end
    end
    if (wr_en && (int'(wr_bank) < S) && (int'(wr_offset) < W_MAX)) begin
      written[int'(wr_buf)][int'(wr_bank)][int'(wr_offset)] <= 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      read_ok[p] = 1'b1;
      for (int t = 0; t < S; t++) begin
        if ((int'(rd_offset[p]) < W_MAX) && !written[int'(rd_buf)][t][int'(rd_offset[p])]) begin
          read_ok[p] = 1'b0;
        end
      end
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_en & ~read_ok) == '0);

endmodule

bind rsc_llr_store rsc_llr_store_chk #(
    .S    (S),
    .STEPS(STEPS)
) u_llr_store_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_en    (frame.wr_en),
    .wr_first (frame.wr_first),
    .rec_push (frame.rec_push),
    .push_loss(frame.rec.loss),
    .rec_valid(rd.rec_valid),
    .rec_pop  (rd.rec_pop),
    .head_loss(rd.rec.loss),
    .rd_en    (rd.rd_en),
    .rd_offset(rd.rd_offset),
    .rd_valid (rd.rd_valid),
    .wr_buf   (wr_buf),
    .rd_buf   (rd_buf),
    .open     (open),
    .wr_offset(cur_offset),
    .wr_bank  (cur_bank),
    .full     (full),
    .rd_w     (buf_w[rd_buf]),
    .count    (count)
);
