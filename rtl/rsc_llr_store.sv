// Channel LLR store

module rsc_llr_store
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_LARGE,
    parameter int unsigned STEPS = 1
) (
    input logic               clk,
    input logic               rst_n,
          rsc_frame_if.store  frame,
          rsc_llr_rd_if.store rd
);

  localparam int unsigned NUM_BUFFERS = 2;
  localparam int unsigned W_MAX = N_MAX / S;

  // Words of one symbol per step, each with its own parity bit, and one port per step
  localparam int unsigned WORDS = (W_MAX + STEPS - 1) / STEPS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned WORD_SHIFT = $clog2(STEPS);
  localparam int unsigned LANE_SEL_W = (STEPS > 1) ? WORD_SHIFT : 1;
  localparam int unsigned WORD_W = STEPS * LLR_W;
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
  logic [NUM_BUFFERS-1:0][S-1:0][STEPS-1:0] req;
  logic [NUM_BUFFERS-1:0][S-1:0][STEPS-1:0] we;
  logic [NUM_BUFFERS-1:0][S-1:0][STEPS-1:0][ADDR_W-1:0] addr;
  logic [STEPS-1:0][WORD_W-1:0] wdata;
  logic [STEPS-1:0][WORD_W-1:0] wmask;
  logic [NUM_BUFFERS-1:0][S-1:0][STEPS-1:0][WORD_W-1:0] rdata;
  logic [NUM_BUFFERS-1:0][S-1:0][STEPS-1:0][STEPS-1:0] parity_err;
  logic [NUM_BUFFERS-1:0][S-1:0][STEPS-1:0] rvalid_unused;
  logic [STEPS-1:0][ADDR_W-1:0] rd_word;
  logic [STEPS-1:0][LANE_SEL_W-1:0] rd_lane;
  logic [ADDR_W-1:0] wr_word;
  logic [LANE_SEL_W-1:0] wr_lane;
  logic [STEPS-1:0] read_q;
  logic rd_buf_q;
  logic [STEPS-1:0][LANE_SEL_W-1:0] rd_lane_q;
  logic [STEPS-1:0][S-1:0] bank_err;
  logic [STEPS-1:0][BANK_W-1:0] err_bank;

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

  // Split symbol offsets into word and lane
  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      rd_word[p] = ADDR_W'(rd.rd_offset[p] >> WORD_SHIFT);
      rd_lane[p] = (STEPS > 1) ? LANE_SEL_W'(rd.rd_offset[p]) : '0;
    end
  end

  assign wr_word = ADDR_W'(cur_offset >> WORD_SHIFT);
  assign wr_lane = (STEPS > 1) ? LANE_SEL_W'(cur_offset) : '0;

  // Write the symbol into its lane through port A, with the other lane masked
  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      wdata[p] = {STEPS{frame.wr_llr}};
      for (int l = 0; l < STEPS; l++) begin
        wmask[p][l*LLR_W+:LLR_W] = {LLR_W{wr_lane == LANE_SEL_W'(l)}};
      end
    end
  end

  // Write one bank of the open buffer, read all banks of the head frame on each port
  always_comb begin
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      for (int t = 0; t < S; t++) begin
        for (int p = 0; p < STEPS; p++) begin
          if (rd.rd_en[p] && (rd_buf == 1'(b))) begin
            req[b][t][p]  = 1'b1;
            we[b][t][p]   = 1'b0;
            addr[b][t][p] = rd_word[p];
          end else begin
            req[b][t][p] = (p == 0) && frame.wr_en && (wr_buf == 1'(b)) &&
                (cur_bank == WR_BANK_W'(t));
            we[b][t][p] = 1'b1;
            addr[b][t][p] = wr_word;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buf
    for (genvar t = 0; t < S; t++) begin : g_bank
      rsc_ram #(
          .DEPTH(WORDS),
          .WIDTH(WORD_W),
          .LANES(STEPS),
          .PORTS(STEPS)
      ) u_ram (
          .clk       (clk),
          .rst_n     (rst_n),
          .req       (req[b][t]),
          .we        (we[b][t]),
          .addr      (addr[b][t]),
          .wdata     (wdata),
          .wmask     (wmask),
          .rdata     (rdata[b][t]),
          .rvalid    (rvalid_unused[b][t]),
          .parity_err(parity_err[b][t])
      );
    end
  end

  // Select the buffer and the lanes read last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q   <= '0;
      rd_buf_q <= 1'b0;
    end else begin
      read_q <= rd.rd_en;
      if (rd.rd_en != '0) begin
        rd_buf_q <= rd_buf;
      end
    end
  end

  if (STEPS > 1) begin : g_lane
    always_ff @(posedge clk) begin
      for (int p = 0; p < STEPS; p++) begin
        if (rd.rd_en[p]) begin
          rd_lane_q[p] <= rd_lane[p];
        end
      end
    end
  end else begin : g_one_lane
    logic unused_lane;

    assign rd_lane_q   = '0;
    assign unused_lane = ^rd_lane;
  end

  // Find the lowest bank with a parity error in each port's symbol
  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      err_bank[p] = '0;
      for (int t = S - 1; t >= 0; t--) begin
        bank_err[p][t] = read_q[p] && parity_err[rd_buf_q][t][p][rd_lane_q[p]];
        if (bank_err[p][t]) begin
          err_bank[p] = BANK_W'(t);
        end
      end
    end
  end

  // Register the symbols and the parity result before they leave the store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.rd_valid      <= '0;
      rd.rd_parity_err <= '0;
      rd.rd_err_bank   <= '0;
    end else begin
      for (int p = 0; p < STEPS; p++) begin
        rd.rd_valid[p]      <= read_q[p];
        rd.rd_parity_err[p] <= |bank_err[p];
        rd.rd_err_bank[p]   <= err_bank[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < STEPS; p++) begin
      if (read_q[p]) begin
        for (int t = 0; t < S; t++) begin
          rd.rd_llr[p][t] <= llr_t'(rdata[rd_buf_q][t][p][rd_lane_q[p]*LLR_W+:LLR_W]);
        end
      end
    end
  end

  assign rd.rec_buffer = rd_buf;

endmodule
