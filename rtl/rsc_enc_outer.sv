// Encoder outer code, CRC, tail and puncturing

module rsc_enc_outer
  import rsc_pkg::*;
#(
    parameter int unsigned WORD_W = 8,
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                                        start,
    input logic                                        kill,
    input logic     [          K_W-1:0]                data_bits,
    input crc_len_e                                    crc_len,
    input logic     [     CRC_COLS-1:0][CRC_MAX_W-1:0] crc_cols,
    input logic     [              3:0]                punct_period,
    input logic     [2*PUNCT_P_MAX-1:0]                punct_mask,
    input trellis_t                                    trellis,

    input  logic                  word_valid,
    output logic                  word_pop,
    input  logic [AXI_DATA_W-1:0] word,

    output logic              wr_req,
    output logic [ADDR_W-1:0] wr_addr,
    output logic [WORD_W-1:0] wr_data,

    output logic done
);

  localparam int unsigned BITS_W = $clog2(AXI_DATA_W + 1);
  localparam int unsigned FILL_W = $clog2(WORD_W);
  localparam int unsigned PHASE_W = $clog2(PUNCT_P_MAX);
  localparam int unsigned CRC_LEN_W = $clog2(CRC_MAX_W + 1);
  localparam int unsigned TAIL_W = $clog2(TAIL_STEPS + 1);

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_DATA,
    OUT_CRC,
    OUT_TAIL,
    OUT_FLUSH,
    OUT_DONE
  } out_state_e;

  out_state_e                            phase;

  // Next-state and code tables per current state
  logic       [     M_MAX-1:0]           sel_table;
  logic       [     M_MAX-1:0]           sel_q;
  logic       [     M_MAX-1:0][1:0][1:0] code_table;
  logic       [     M_MAX-1:0][1:0][1:0] code_q;
  logic       [   STATE_W-1:0]           state_mask;
  logic       [   STATE_W-1:0]           state_mask_q;

  // Step sources
  logic       [AXI_DATA_W-1:0]           cur_word;
  logic       [    BITS_W-1:0]           cur_left;
  logic       [       K_W-1:0]           load_left;
  logic       [    BITS_W-1:0]           load_bits;
  logic                                  load_now;
  logic       [ CRC_MAX_W-1:0]           crc;
  logic       [ CRC_MAX_W-1:0]           crc_shift;
  logic       [ CRC_LEN_W-1:0]           crc_bits;
  logic       [ CRC_LEN_W-1:0]           crc_left;
  logic       [    TAIL_W-1:0]           tail_left;

  // One trellis step
  logic                                  step;
  logic                                  in_bit;
  logic                                  shift_bit;
  logic       [   STATE_W-1:0]           state;
  logic       [           1:0]           code;
  logic       [   PHASE_W-1:0]           punct_phase;
  logic                                  keep0;
  logic                                  keep1;

  // Packing of kept bits into RAM words
  logic       [    FILL_W-1:0]           fill;
  logic       [    WORD_W-1:0]           pack;
  logic       [      WORD_W:0]           merged;
  logic       [      FILL_W:0]           total;
  logic                                  full;

  // Fields that the job engine checks and the decoder uses
  logic                                  unused_trellis;
  assign unused_trellis = ^{trellis.valid, trellis.tie_pred1};

  // Build the tables for the shift-register numbering
  always_comb begin
    state_mask = STATE_W'((32'(1) << trellis.nu) - 1);
    for (int p = 0; p < M_MAX; p++) begin
      logic [STATE_W-1:0] q0;
      logic pred;
      q0 = STATE_W'(p << 1) & state_mask;
      pred = (trellis.nu != '0) ? p[trellis.nu-1] : 1'b0;
      sel_table[p] = trellis.lab_m[q0|STATE_W'(1)][pred];
      code_table[p][0] = trellis.lab_c[q0][pred];
      code_table[p][1] = trellis.lab_c[q0|STATE_W'(1)][pred];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_q        <= '0;
      code_q       <= '0;
      state_mask_q <= '0;
    end else if (start) begin
      sel_q        <= sel_table;
      code_q       <= code_table;
      state_mask_q <= state_mask;
    end
  end

  // Load the next data word as the current one runs out
  assign load_bits = (load_left >= K_W'(AXI_DATA_W)) ? BITS_W'(AXI_DATA_W) : BITS_W'(load_left);
  assign load_now = (phase == OUT_DATA) && word_valid && (load_left != '0) &&
      ((cur_left == '0) || (cur_left == BITS_W'(1) && step));
  assign word_pop = load_now;

  // CRC over the data words as they are loaded
  rsc_crc64 u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .init   (start),
      .valid  (load_now),
      .data   (word),
      .bits   (load_bits),
      .crc_len(crc_len),
      .cols   (crc_cols),
      .crc    (crc)
  );

  always_comb begin
    case (crc_len)
      CRC_16:  crc_bits = CRC_LEN_W'(16);
      CRC_24:  crc_bits = CRC_LEN_W'(24);
      CRC_32:  crc_bits = CRC_LEN_W'(32);
      default: crc_bits = '0;
    endcase
  end

  // Pick the edge of this step
  assign step = ((phase == OUT_DATA) && (cur_left != '0)) || (phase == OUT_CRC) ||
      (phase == OUT_TAIL);
  assign in_bit = (phase == OUT_DATA) ? cur_word[0] : crc_shift[CRC_MAX_W-1];
  assign shift_bit = (phase == OUT_TAIL) ? 1'b0 : (sel_q[state] == in_bit);
  assign code = code_q[state][shift_bit];

  // Puncture
  assign keep0 = punct_mask[{punct_phase, 1'b0}];
  assign keep1 = punct_mask[{punct_phase, 1'b1}];

  // Insert the kept bits after the ones already packed, y0 first
  always_comb begin
    merged = {1'b0, pack};
    total  = {1'b0, fill};
    if (step && keep0) begin
      merged[total] = code[1];
      total = total + 1'b1;
    end
    if (step && keep1) begin
      merged[total] = code[0];
      total = total + 1'b1;
    end
    full = total[FILL_W];
  end

  // Step sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase       <= OUT_IDLE;
      state       <= '0;
      punct_phase <= '0;
      cur_left    <= '0;
      load_left   <= '0;
      crc_left    <= '0;
      tail_left   <= '0;
      crc_shift   <= '0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;

      // Advance the trellis and the puncture period
      if (step) begin
        state <= ((state << 1) | STATE_W'(shift_bit)) & state_mask_q;
        if (32'(punct_phase) + 1 >= 32'(punct_period)) begin
          punct_phase <= '0;
        end else begin
          punct_phase <= punct_phase + PHASE_W'(1);
        end
      end

      // Count data bits
      if (load_now) begin
        cur_left  <= load_bits;
        load_left <= load_left - K_W'(load_bits);
      end else if (step && phase == OUT_DATA) begin
        cur_left <= cur_left - BITS_W'(1);
      end

      case (phase)
        OUT_DATA: begin
          // The register already holds the last word, which was loaded at least a clock ago
          if (step && cur_left == BITS_W'(1) && load_left == '0) begin
            crc_shift <= crc << (CRC_LEN_W'(CRC_MAX_W) - crc_bits);
            crc_left  <= crc_bits;
            tail_left <= TAIL_W'(TAIL_STEPS);
            phase     <= (crc_bits == '0) ? OUT_TAIL : OUT_CRC;
          end
        end

        OUT_CRC: begin
          crc_shift <= crc_shift << 1;
          crc_left  <= crc_left - CRC_LEN_W'(1);
          if (crc_left == CRC_LEN_W'(1)) begin
            phase <= OUT_TAIL;
          end
        end

        OUT_TAIL: begin
          tail_left <= tail_left - TAIL_W'(1);
          if (tail_left == TAIL_W'(1)) begin
            phase <= OUT_FLUSH;
          end
        end

        OUT_FLUSH: phase <= OUT_DONE;

        OUT_DONE: begin
          done  <= 1'b1;
          phase <= OUT_IDLE;
        end

        default: ;
      endcase

      // Restart on a new job and abandon the block on a stop
      if (start) begin
        phase       <= OUT_DATA;
        state       <= '0;
        punct_phase <= '0;
        cur_left    <= '0;
        load_left   <= data_bits;
      end else if (kill) begin
        phase <= OUT_IDLE;
      end
    end
  end

  // Current word shifts out LSB first
  always_ff @(posedge clk) begin
    if (load_now) begin
      cur_word <= word;
    end else if (step && phase == OUT_DATA) begin
      cur_word <= cur_word >> 1;
    end
  end

  // Write each full word, and the partial last word in the flush step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill    <= '0;
      pack    <= '0;
      wr_req  <= 1'b0;
      wr_addr <= '0;
      wr_data <= '0;
    end else begin
      wr_req <= 1'b0;
      if (wr_req) begin
        wr_addr <= wr_addr + ADDR_W'(1);
      end

      if (start) begin
        fill    <= '0;
        pack    <= '0;
        wr_addr <= '0;
      end else if (step) begin
        fill <= total[FILL_W-1:0];
        pack <= full ? {{(WORD_W - 1) {1'b0}}, merged[WORD_W]} : merged[WORD_W-1:0];
        if (full) begin
          wr_req  <= !kill;
          wr_data <= merged[WORD_W-1:0];
        end
      end else if (phase == OUT_FLUSH && fill != '0 && !kill) begin
        wr_req  <= 1'b1;
        wr_data <= pack;
      end
    end
  end

endmodule
