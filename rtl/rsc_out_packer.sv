// Decision packer, CRC check and output DMA

module rsc_out_packer
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned DEC_DEPTH = 33,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned DEC_ADDR_W = (DEC_DEPTH > 1) ? $clog2(DEC_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Pass control, the job fields stay stable during a pass
    input  logic                                      start,
    input  logic                                      kill,
    input  logic                                      compare,
    input  logic                                      buffer,
    input  logic      [       K_W-1:0]                k,
    input  crc_len_e                                  crc_len,
    input  logic      [     S_MAX-1:0][   STEP_W-1:0] own_step,
    input  logic      [  CRC_COLS-1:0][CRC_MAX_W-1:0] crc_cols,
    input  logic      [AXI_ADDR_W-1:0]                out_addr,
    output logic                                      busy,
    output logic                                      done,
    output logic                                      crc_pass,
    output logic                                      changed,
    output logic                                      bus_err,
    output axi_resp_e                                 bus_resp,
    output logic      [AXI_ADDR_W-1:0]                bus_addr,

    // Decision memory reads
    output logic                  rd_req,
    output logic                  rd_both,
    output logic                  rd_buffer,
    output logic [    LANE_W-1:0] rd_bank,
    output logic [DEC_ADDR_W-1:0] rd_addr,
    input  logic [DEC_WORD_W-1:0] rd_data,
    input  logic [DEC_WORD_W-1:0] rd_data_other,
    input  logic                  rd_parity_err,
    input  logic                  rd_parity_err_other,

    // AXI write client
    output logic                       wr_req_valid,
    input  logic                       wr_req_ready,
    output logic      [AXI_ADDR_W-1:0] wr_req_addr,
    output logic      [           3:0] wr_req_len,
    output logic                       wr_data_valid,
    input  logic                       wr_data_ready,
    output logic      [AXI_DATA_W-1:0] wr_data,
    output logic      [AXI_STRB_W-1:0] wr_data_strb,
    output logic                       wr_data_last,
    input  logic                       wr_rsp_valid,
    input  logic                       wr_rsp_err,
    input  axi_resp_e                  wr_rsp_resp,

    // Parity errors
    output logic                  parity_err,
    output logic [AXI_ADDR_W-1:0] parity_addr
);

  localparam int unsigned BITS_W = $clog2(DEC_WORD_W + 1);
  localparam int unsigned SHIFT = $clog2(DEC_WORD_W);
  localparam int unsigned WORDS_W = K_W - SHIFT + 1;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FIFO_SLACK = 5;
  localparam int unsigned MAX_OUTSTANDING = 2;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned BEAT_BYTES_W = 3;

  // Info bits held by each bank
  logic [S-1:0][STEP_W-1:0] bank_bits;

  always_comb begin
    for (int b = 0; b < S; b++) begin
      logic [STEP_W-1:0] first;
      logic [STEP_W-1:0] next;
      first = (own_step[b] < STEP_W'(k)) ? own_step[b] : STEP_W'(k);
      if (b == S - 1) begin
        next = STEP_W'(k);
      end else begin
        next = (own_step[b+1] < STEP_W'(k)) ? own_step[b+1] : STEP_W'(k);
      end
      bank_bits[b] = (next > first) ? next - first : '0;
    end
  end

  // Walk the banks in step order
  logic stopping;
  logic reading;
  logic credit;
  logic [LANE_W-1:0] bank;
  logic [DEC_ADDR_W-1:0] word;
  logic [STEP_W-1:0] bits_left;
  logic last_bank;
  logic last_word;
  logic [BITS_W-1:0] word_bits;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign last_bank = bank == LANE_W'(S - 1);
  assign last_word = bits_left <= STEP_W'(DEC_WORD_W);
  assign word_bits = last_word ? BITS_W'(bits_left) : BITS_W'(DEC_WORD_W);
  assign credit    = fifo_count <= FIFO_COUNT_W'(FIFO_DEPTH - FIFO_SLACK);
  assign rd_req    = reading && !stopping && credit && bits_left != '0;
  assign rd_both   = compare;
  assign rd_buffer = buffer;
  assign rd_bank   = bank;
  assign rd_addr   = word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      bank      <= '0;
      word      <= '0;
      bits_left <= '0;
    end else if (start) begin
      reading   <= 1'b1;
      bank      <= '0;
      word      <= '0;
      bits_left <= bank_bits[0];
    end else if (stopping) begin
      reading <= 1'b0;
    end else if (reading && (bits_left == '0 || rd_req)) begin
      if (bits_left == '0 || last_word) begin
        if (last_bank) begin
          reading <= 1'b0;
        end
        bank      <= bank + 1'b1;
        word      <= '0;
        bits_left <= bank_bits[LANE_W'(bank+1'b1)];
      end else begin
        word      <= word + 1'b1;
        bits_left <= bits_left - STEP_W'(DEC_WORD_W);
      end
    end
  end

  // Hold the word fields for the read latency
  logic s1_valid;
  logic [BITS_W-1:0] s1_bits;
  logic [LANE_W-1:0] s1_bank;
  logic [DEC_ADDR_W-1:0] s1_word;
  logic s1_last;
  logic s2_valid;
  logic [BITS_W-1:0] s2_bits;
  logic [LANE_W-1:0] s2_bank;
  logic [DEC_ADDR_W-1:0] s2_word;
  logic s2_last;
  logic s2_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_last  <= 1'b0;
      s2_valid <= 1'b0;
      s2_last  <= 1'b0;
    end else begin
      s1_valid <= rd_req;
      s1_last  <= reading && !stopping && last_bank && (bits_left == '0 || (rd_req && last_word));
      s2_valid <= s1_valid;
      s2_last  <= s1_last;
    end
  end

  always_ff @(posedge clk) begin
    s1_bits <= word_bits;
    s1_bank <= bank;
    s1_word <= word;
    s2_bits <= s1_bits;
    s2_bank <= s1_bank;
    s2_word <= s1_word;
  end

  // Compare the buffers and check parity as words return
  assign s2_bad = s2_valid && (rd_parity_err || (compare && rd_parity_err_other));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_err <= 1'b0;
      changed    <= 1'b0;
    end else begin
      parity_err <= s2_bad && !stopping;
      if (start) begin
        changed <= !compare;
      end else if (s2_valid && rd_data != rd_data_other) begin
        changed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_bad) begin
      parity_addr <= (AXI_ADDR_W'(rd_parity_err ? buffer : !buffer) << (PAR_WORD_W + PAR_BANK_W)) |
          (AXI_ADDR_W'(s2_bank) << PAR_WORD_W) | AXI_ADDR_W'(s2_word);
    end
  end

  // Join the bank segments into one stream of 64-bit words
  logic [DEC_WORD_W-1:0] held;
  logic [BITS_W-1:0] held_bits;
  logic [DEC_WORD_W-1:0] incoming;
  logic [DEC_WORD_W-1:0] held_valid;
  logic [2*DEC_WORD_W-1:0] joined;
  logic [BITS_W:0] total;
  logic flush;
  logic stream_valid;
  logic [DEC_WORD_W-1:0] stream_data;
  logic [BITS_W-1:0] stream_bits;
  logic [WORDS_W-1:0] stream_index;

  assign incoming = (s2_bits >= BITS_W'(DEC_WORD_W)) ? rd_data :
      rd_data & ((DEC_WORD_W'(1) << s2_bits) - 1'b1);

  // Bits of held above held_bits are stale after a flush or a new pass
  assign held_valid = held & ((DEC_WORD_W'(1) << held_bits) - 1'b1);
  assign joined = {{DEC_WORD_W{1'b0}}, held_valid} | ({{DEC_WORD_W{1'b0}}, incoming} << held_bits);
  assign total = (BITS_W + 1)'(held_bits) + (BITS_W + 1)'(s2_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_bits    <= '0;
      flush        <= 1'b0;
      stream_valid <= 1'b0;
      stream_index <= '0;
    end else begin
      flush        <= s2_last && !stopping;
      stream_valid <= 1'b0;
      if (stream_valid) begin
        stream_index <= stream_index + 1'b1;
      end
      if (start) begin
        held_bits    <= '0;
        stream_index <= '0;
      end else if (stopping) begin
        held_bits <= '0;
      end else if (s2_valid) begin
        if (total >= (BITS_W + 1)'(DEC_WORD_W)) begin
          stream_valid <= 1'b1;
          held_bits    <= BITS_W'(total - (BITS_W + 1)'(DEC_WORD_W));
        end else begin
          held_bits <= BITS_W'(total);
        end
      end else if (flush && held_bits != '0) begin
        stream_valid <= 1'b1;
        held_bits    <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      if (total >= (BITS_W + 1)'(DEC_WORD_W)) begin
        stream_data <= joined[DEC_WORD_W-1:0];
        stream_bits <= BITS_W'(DEC_WORD_W);
        held        <= joined[2*DEC_WORD_W-1:DEC_WORD_W];
      end else begin
        held <= joined[DEC_WORD_W-1:0];
      end
    end else if (flush) begin
      stream_data <= held;
      stream_bits <= held_bits;
    end
  end

  // Run the CRC over all K bits
  logic [CRC_MAX_W-1:0] crc;
  logic stream_done;
  logic [WORDS_W-1:0] stream_words;

  assign stream_words = WORDS_W'((k + K_W'(DEC_WORD_W - 1)) >> SHIFT);

  rsc_crc64 u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .init   (start),
      .valid  (stream_valid),
      .data   (stream_data),
      .bits   (stream_bits),
      .crc_len(crc_len),
      .cols   (crc_cols),
      .crc    (crc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_done <= 1'b0;
    end else if (start) begin
      stream_done <= 1'b0;
    end else if (stream_valid && stream_index == stream_words - 1'b1) begin
      stream_done <= 1'b1;
    end
  end

  assign crc_pass = crc == '0;

  // Queue the data words for the DMA
  logic [K_W-1:0] data_bits;
  logic [WORDS_W-1:0] data_words;
  logic [BITS_W-1:0] tail_bits;
  logic [DEC_WORD_W-1:0] fifo_data[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_wr;
  logic [FIFO_PTR_W-1:0] fifo_rd;
  logic fifo_push;
  logic fifo_pop;
  logic [DEC_WORD_W-1:0] tail_mask;

  always_comb begin
    case (crc_len)
      CRC_16:  data_bits = k - K_W'(16);
      CRC_24:  data_bits = k - K_W'(24);
      CRC_32:  data_bits = k - K_W'(32);
      default: data_bits = k;
    endcase
    data_words = WORDS_W'((data_bits + K_W'(DEC_WORD_W - 1)) >> SHIFT);
    tail_bits  = BITS_W'(data_bits[SHIFT-1:0]);
    tail_mask  = (tail_bits == '0) ? '1 : (DEC_WORD_W'(1) << tail_bits) - 1'b1;
  end

  assign fifo_push = stream_valid && stream_index < data_words && !stopping;

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_data[fifo_wr] <= (stream_index == data_words - 1'b1) ? stream_data & tail_mask :
          stream_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr    <= '0;
      fifo_rd    <= '0;
      fifo_count <= '0;
    end else if (start) begin
      fifo_wr    <= '0;
      fifo_rd    <= '0;
      fifo_count <= '0;
    end else begin
      fifo_wr    <= fifo_wr + FIFO_PTR_W'(fifo_push);
      fifo_rd    <= fifo_rd + FIFO_PTR_W'(fifo_pop);
      fifo_count <= fifo_count + FIFO_COUNT_W'(fifo_push) - FIFO_COUNT_W'(fifo_pop);
    end
  end

  // Request bursts of up to 16 beats inside one 4 KB page
  logic [WORDS_W-1:0] req_words;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] outstanding;
  logic [WORDS_W-1:0] req_left;
  logic [PAGE_W-BEAT_BYTES_W:0] page_left;
  logic [4:0] burst;
  logic req_fire;
  logic rsp_fire;
  logic [MAX_OUTSTANDING-1:0][3:0] len_queue;
  logic [1:0] len_count;
  logic len_free;
  logic [3:0] beat;
  logic beat_fire;
  logic burst_end;

  assign req_left = data_words - req_words;
  assign page_left = (PAGE_W - BEAT_BYTES_W + 1)'(((PAGE_W + 1)'(1) << PAGE_W) -
      (PAGE_W + 1)'(req_addr[PAGE_W-1:0]) >> BEAT_BYTES_W);

  always_comb begin
    burst = 5'(AXI_MAX_BURST);
    if (req_left < WORDS_W'(burst)) begin
      burst = 5'(req_left);
    end
    if (page_left < (PAGE_W - BEAT_BYTES_W + 1)'(burst)) begin
      burst = 5'(page_left);
    end
  end

  assign wr_req_valid = busy && !stopping && req_words < data_words &&
      outstanding < 2'(MAX_OUTSTANDING) && len_free;
  assign wr_req_addr = req_addr;
  assign wr_req_len = 4'(burst - 1'b1);
  assign req_fire = wr_req_valid && wr_req_ready;
  assign rsp_fire = wr_rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_words   <= '0;
      req_addr    <= '0;
      outstanding <= '0;
    end else begin
      if (start) begin
        req_words <= '0;
        req_addr  <= out_addr;
      end else if (req_fire) begin
        req_words <= req_words + WORDS_W'(burst);
        req_addr  <= req_addr + (AXI_ADDR_W'(burst) << BEAT_BYTES_W);
      end
      outstanding <= outstanding + 2'(req_fire) - 2'(rsp_fire);
    end
  end

  // Addresses of the bursts waiting for a response
  logic [MAX_OUTSTANDING-1:0][AXI_ADDR_W-1:0] rsp_addr_queue;

  always_ff @(posedge clk) begin
    if (rsp_fire) begin
      rsp_addr_queue[0] <= rsp_addr_queue[1];
    end
    if (req_fire) begin
      if (outstanding == '0 || (outstanding == 2'd1 && rsp_fire)) begin
        rsp_addr_queue[0] <= req_addr;
      end else begin
        rsp_addr_queue[1] <= req_addr;
      end
    end
  end

  // Burst lengths for the data side, in request order
  assign len_free  = len_count < 2'(MAX_OUTSTANDING);
  assign beat_fire = wr_data_valid && wr_data_ready;
  assign burst_end = beat_fire && beat == len_queue[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_count <= '0;
      beat      <= '0;
    end else begin
      len_count <= len_count + 2'(req_fire) - 2'(burst_end);
      if (burst_end) begin
        beat <= '0;
      end else if (beat_fire) begin
        beat <= beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (burst_end) begin
      len_queue[0] <= (len_count == 2'd2) ? len_queue[1] : wr_req_len;
    end
    if (req_fire && (len_count == 2'd0 || (len_count == 2'd1 && burst_end))) begin
      len_queue[0] <= wr_req_len;
    end else if (req_fire) begin
      len_queue[1] <= wr_req_len;
    end
  end

  // Send the beats, with empty strobes once the pass is stopping
  assign wr_data_valid = len_count != '0 && (stopping || fifo_count != '0);
  assign wr_data       = stopping ? '0 : fifo_data[fifo_rd];
  assign wr_data_strb  = stopping ? '0 : '1;
  assign wr_data_last  = beat == len_queue[0];
  assign fifo_pop      = beat_fire && fifo_count != '0;

  // Stop on a kill, a parity error or an error response, then drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy     <= 1'b0;
      stopping <= 1'b0;
      bus_err  <= 1'b0;
      bus_resp <= AXI_RESP_OKAY;
      bus_addr <= '0;
      done     <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy     <= 1'b1;
        stopping <= 1'b0;
        bus_err  <= 1'b0;
      end else if (busy) begin
        if (kill || s2_bad || (rsp_fire && wr_rsp_err)) begin
          stopping <= 1'b1;
        end
        if (rsp_fire && wr_rsp_err && !bus_err) begin
          bus_err  <= 1'b1;
          bus_resp <= wr_rsp_resp;
          bus_addr <= rsp_addr_queue[0];
        end
        if (outstanding == '0 && len_count == '0 && !req_fire &&
            (stopping || (stream_done && req_words == data_words && fifo_count == '0))) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

endmodule
