// Encoder data reader

module rsc_enc_reader
  import rsc_pkg::*;
#(
    parameter  int unsigned WORDS_MAX = (K_MAX + AXI_DATA_W - 1) / AXI_DATA_W,
    localparam int unsigned COUNT_W   = $clog2(WORDS_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic                  kill,
    input logic [AXI_ADDR_W-1:0] in_addr,
    input logic [   COUNT_W-1:0] words,

    rsc_axi_rd_if.client rd,

    output logic                  word_valid,
    input  logic                  word_pop,
    output logic [AXI_DATA_W-1:0] word,

    output logic                       busy,
    output logic                       bus_err,
    output axi_resp_e                  bus_err_resp,
    output logic      [AXI_ADDR_W-1:0] bus_err_addr
);

  // Four-beat bursts into an eight-word buffer keep two bursts in flight while one word lasts
  // 64 clocks in the outer encoder, and keep the drain after an error short.
  localparam int unsigned BURST_WORDS = 4;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned MAX_BURSTS = 2;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BURSTS_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned BYTE_W = $clog2(AXI_DATA_W / 8);
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned PAGE_WORDS_W = PAGE_W - BYTE_W + 1;
  localparam int unsigned LEN_W = $clog2(BURST_WORDS + 1);

  // Request side
  logic                                     active;
  logic                                     stopped;
  logic [   AXI_ADDR_W-1:0]                 next_addr;
  logic [      COUNT_W-1:0]                 words_left;
  logic [PAGE_W-BYTE_W-1:0]                 page_offset;
  logic [ PAGE_WORDS_W-1:0]                 page_words;
  logic [        LEN_W-1:0]                 burst_len;
  logic [      LEVEL_W-1:0]                 in_flight;
  logic [     BURSTS_W-1:0]                 bursts;
  logic                                     room;
  logic                                     req_fire;

  // Burst start addresses, oldest first
  logic [   MAX_BURSTS-1:0][AXI_ADDR_W-1:0] burst_addr;

  // Data side
  logic                                     beat;
  logic                                     beat_last;
  logic                                     keep_beat;
  logic [   AXI_DATA_W-1:0]                 fifo        [FIFO_DEPTH];
  logic [        PTR_W-1:0]                 wr_ptr;
  logic [        PTR_W-1:0]                 rd_ptr;
  logic [      LEVEL_W-1:0]                 level;

  // Size the next burst
  assign page_offset = next_addr[PAGE_W-1:BYTE_W];
  assign page_words  = PAGE_WORDS_W'(1 << (PAGE_W - BYTE_W)) - PAGE_WORDS_W'(page_offset);

  always_comb begin
    burst_len = LEN_W'(BURST_WORDS);
    if (words_left < COUNT_W'(BURST_WORDS)) begin
      burst_len = LEN_W'(words_left);
    end
    if (page_words < PAGE_WORDS_W'(burst_len)) begin
      burst_len = LEN_W'(page_words);
    end
  end

  // Request only what the buffer can take
  assign room = (32'(level) + 32'(in_flight) + 32'(burst_len)) <= FIFO_DEPTH;
  assign rd.req_valid = active && !stopped && !kill && (words_left != '0) && room &&
      (bursts < BURSTS_W'(MAX_BURSTS));
  assign rd.req_addr = next_addr;
  assign rd.req_len = 4'(burst_len - LEN_W'(1));
  assign req_fire = rd.req_valid && rd.req_ready;

  // Take every beat and drop those after an error or a stop
  assign rd.data_ready = 1'b1;
  assign beat = rd.data_valid;
  assign beat_last = beat && rd.data_last;
  assign keep_beat = beat && !rd.data_err && !stopped && !kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      stopped      <= 1'b0;
      next_addr    <= '0;
      words_left   <= '0;
      in_flight    <= '0;
      bursts       <= '0;
      burst_addr   <= '0;
      bus_err      <= 1'b0;
      bus_err_resp <= AXI_RESP_OKAY;
      bus_err_addr <= '0;
    end else begin
      // Start a job
      if (start) begin
        active       <= 1'b1;
        stopped      <= 1'b0;
        next_addr    <= in_addr;
        words_left   <= words;
        bus_err      <= 1'b0;
        bus_err_resp <= AXI_RESP_OKAY;
        bus_err_addr <= '0;
      end else if (kill) begin
        stopped <= 1'b1;
      end

      // Issue a burst
      if (req_fire) begin
        next_addr  <= next_addr + (AXI_ADDR_W'(burst_len) << BYTE_W);
        words_left <= words_left - COUNT_W'(burst_len);
      end

      // Count words and bursts in flight
      in_flight <= in_flight + (req_fire ? LEVEL_W'(burst_len) : '0) - LEVEL_W'(beat);
      bursts    <= bursts + BURSTS_W'(req_fire) - BURSTS_W'(beat_last);

      // Keep the start address of each burst until its last beat
      if (beat_last) begin
        burst_addr[0] <= burst_addr[1];
      end
      if (req_fire) begin
        burst_addr[1'(bursts-BURSTS_W'(beat_last))] <= next_addr;
      end

      // Record the first error response
      if (beat && rd.data_err && !bus_err && !stopped) begin
        bus_err      <= 1'b1;
        bus_err_resp <= rd.data_resp;
        bus_err_addr <= burst_addr[0];
        stopped      <= 1'b1;
      end

      // Go idle once every burst has drained
      if (active && !start && (stopped || kill || words_left == '0) && bursts == '0 && !req_fire) begin
        active <= 1'b0;
      end
    end
  end

  // Word buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      level  <= '0;
    end else if (start) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      level  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(keep_beat);
      rd_ptr <= rd_ptr + PTR_W'(word_pop);
      level  <= level + LEVEL_W'(keep_beat) - LEVEL_W'(word_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (keep_beat) begin
      fifo[wr_ptr] <= rd.data;
    end
  end

  assign word_valid = (level != '0);
  assign word = fifo[rd_ptr];

  // Busy until the last burst has drained
  assign busy = active || (bursts != '0);

endmodule
