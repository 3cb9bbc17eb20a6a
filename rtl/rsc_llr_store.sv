// Channel LLR store

module rsc_llr_store
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_LARGE
) (
    input logic               clk,
    input logic               rst_n,
          rsc_frame_if.store  frame,
          rsc_llr_rd_if.store rd
);

  localparam int unsigned NUM_BUFFERS = 2;
  localparam int unsigned W_MAX = N_MAX / S;
  localparam int unsigned ADDR_W = $clog2(W_MAX);
  localparam int unsigned WR_BANK_W = $clog2(S + 1);
  localparam int unsigned FIFO_PTR_W = $clog2(REC_FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(REC_FIFO_DEPTH + 1);

  // Buffer ownership
  logic wr_buf;
  logic rd_buf;
  logic open;
  logic [NUM_BUFFERS-1:0] full;
  logic [NUM_BUFFERS-1:0][W_W-1:0] buf_w;
  logic close;
  logic release_buf;

  // Write position
  logic [W_W-1:0] wr_offset;
  logic [WR_BANK_W-1:0] wr_bank;
  logic [W_W-1:0] cur_offset;
  logic [WR_BANK_W-1:0] cur_bank;
  logic [W_W-1:0] cur_w;

  // Record queue
  frame_rec_t rec_mem[REC_FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] head;
  logic [FIFO_PTR_W-1:0] tail;
  logic [FIFO_COUNT_W-1:0] count;

  // Memory ports
  logic [NUM_BUFFERS-1:0][S-1:0] req;
  logic [NUM_BUFFERS-1:0][S-1:0] we;
  logic [NUM_BUFFERS-1:0][S-1:0][ADDR_W-1:0] addr;
  logic [NUM_BUFFERS-1:0][S-1:0][LLR_W-1:0] rdata;
  logic [NUM_BUFFERS-1:0][S-1:0] parity_err;
  logic [NUM_BUFFERS-1:0][S-1:0] rvalid_unused;
  logic read_q;
  logic rd_buf_q;
  logic [S-1:0] bank_err;
  logic [BANK_W-1:0] err_bank;

  assign frame.ready = open || !full[wr_buf];
  assign close = frame.rec_push && !frame.rec.loss;
  assign release_buf = rd.rec_pop && rd.rec_valid && !rd.rec.loss;

  // Place symbol i at bank i div W, offset i mod W. Symbols past S * W, which only a slot
  // whose N is not a multiple of S can give, stay in the past-the-end bank and are dropped.
  assign cur_offset = frame.wr_first ? '0 : wr_offset;
  assign cur_bank = frame.wr_first ? '0 : wr_bank;
  assign cur_w = frame.wr_first ? frame.wr_w : buf_w[wr_buf];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_offset <= '0;
      wr_bank   <= '0;
    end else if (frame.wr_en) begin
      if (cur_offset + W_W'(1) >= cur_w) begin
        wr_offset <= '0;
        wr_bank   <= (cur_bank == WR_BANK_W'(S)) ? cur_bank : cur_bank + WR_BANK_W'(1);
      end else begin
        wr_offset <= cur_offset + W_W'(1);
        wr_bank   <= cur_bank;
      end
    end
  end

  // Hand buffers between the writer and the reader
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_buf <= 1'b0;
      rd_buf <= 1'b0;
      open   <= 1'b0;
      full   <= '0;
      buf_w  <= '0;
    end else begin
      if (frame.wr_en && frame.wr_first) begin
        open <= 1'b1;
        buf_w[wr_buf] <= frame.wr_w;
      end
      if (close) begin
        open <= 1'b0;
        full[wr_buf] <= 1'b1;
        wr_buf <= !wr_buf;
      end
      if (release_buf) begin
        full[rd_buf] <= 1'b0;
        rd_buf <= !rd_buf;
      end
    end
  end

  // Queue frame and loss records in arrival order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (frame.rec_push) begin
        tail <= tail + FIFO_PTR_W'(1);
      end
      if (rd.rec_pop && rd.rec_valid) begin
        head <= head + FIFO_PTR_W'(1);
      end
      count <= count + FIFO_COUNT_W'(frame.rec_push) - FIFO_COUNT_W'(rd.rec_pop && rd.rec_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (frame.rec_push) begin
      rec_mem[tail] <= frame.rec;
    end
  end

  assign rd.rec_valid = (count != '0);
  assign rd.rec = rec_mem[head];

  // Write one bank of the open buffer, read all banks of the head frame
  always_comb begin
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      for (int t = 0; t < S; t++) begin
        if (rd.rd_en && (rd_buf == 1'(b))) begin
          req[b][t]  = 1'b1;
          we[b][t]   = 1'b0;
          addr[b][t] = ADDR_W'(rd.rd_offset);
        end else begin
          req[b][t]  = frame.wr_en && (wr_buf == 1'(b)) && (cur_bank == WR_BANK_W'(t));
          we[b][t]   = 1'b1;
          addr[b][t] = ADDR_W'(cur_offset);
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buf
    for (genvar t = 0; t < S; t++) begin : g_bank
      rsc_ram #(
          .DEPTH(W_MAX),
          .WIDTH(LLR_W),
          .LANES(1)
      ) u_ram (
          .clk       (clk),
          .rst_n     (rst_n),
          .req       (req[b][t]),
          .we        (we[b][t]),
          .addr      (addr[b][t]),
          .wdata     (frame.wr_llr),
          .wmask     ({LLR_W{1'b1}}),
          .rdata     (rdata[b][t]),
          .rvalid    (rvalid_unused[b][t]),
          .parity_err(parity_err[b][t])
      );
    end
  end

  // Select the buffer read last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q   <= 1'b0;
      rd_buf_q <= 1'b0;
    end else begin
      read_q <= rd.rd_en;
      if (rd.rd_en) begin
        rd_buf_q <= rd_buf;
      end
    end
  end

  // Find the lowest bank with a parity error
  always_comb begin
    bank_err = read_q ? parity_err[rd_buf_q] : '0;
    err_bank = '0;
    for (int t = S - 1; t >= 0; t--) begin
      if (bank_err[t]) begin
        err_bank = BANK_W'(t);
      end
    end
  end

  // Register the words and the parity result before they leave the store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.rd_valid      <= 1'b0;
      rd.rd_parity_err <= 1'b0;
      rd.rd_err_bank   <= '0;
    end else begin
      rd.rd_valid      <= read_q;
      rd.rd_parity_err <= |bank_err;
      rd.rd_err_bank   <= err_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      for (int t = 0; t < S; t++) begin
        rd.rd_llr[t] <= llr_t'(rdata[rd_buf_q][t]);
      end
    end
  end

  assign rd.rec_buffer = rd_buf;

endmodule
