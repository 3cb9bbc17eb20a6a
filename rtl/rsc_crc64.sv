// CRC over 64-bit words

module rsc_crc64
  import rsc_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               init,
    input  logic                                               valid,
    input  logic     [          DEC_WORD_W-1:0]                data,
    input  logic     [$clog2(DEC_WORD_W+1)-1:0]                bits,
    input  crc_len_e                                           crc_len,
    input  logic     [            CRC_COLS-1:0][CRC_MAX_W-1:0] cols,
    output logic     [           CRC_MAX_W-1:0]                crc
);

  localparam int unsigned BITS_W = $clog2(DEC_WORD_W + 1);
  localparam int unsigned SHIFT_W = $clog2(DEC_WORD_W);

  logic [CRC_MAX_W-1:0] len_mask;
  logic [BITS_W-1:0] len;
  logic [DEC_WORD_W-1:0] reversed;
  logic [DEC_WORD_W-1:0] data_mask;
  logic [DEC_WORD_W-1:0] folded;
  logic [DEC_WORD_W-1:0] aligned;
  logic [CRC_MAX_W-1:0] columns;
  logic [CRC_MAX_W-1:0] remainder;
  logic [CRC_MAX_W-1:0] next_crc;

  // Mask the register to the CRC length
  always_comb begin
    case (crc_len)
      CRC_16:  len = BITS_W'(16);
      CRC_24:  len = BITS_W'(24);
      default: len = BITS_W'(32);
    endcase
    len_mask = CRC_MAX_W'((64'(1) << len) - 1);
  end

  // Fold the register into the first L data bits
  always_comb begin
    reversed = '0;
    case (crc_len)
      CRC_16: begin
        for (int k = 0; k < 16; k++) reversed[k] = crc[15-k];
      end
      CRC_24: begin
        for (int k = 0; k < 24; k++) reversed[k] = crc[23-k];
      end
      default: begin
        for (int k = 0; k < CRC_MAX_W; k++) reversed[k] = crc[CRC_MAX_W-1-k];
      end
    endcase
    data_mask = (bits >= BITS_W'(DEC_WORD_W)) ? '1 : ((DEC_WORD_W'(1) << bits) - 1'b1);
    folded    = (data & data_mask) ^ reversed;
  end

  // A short last word moves to the top so that it meets the last columns
  assign aligned = folded << SHIFT_W'(DEC_WORD_W - int'(bits));

  // Sum the columns of the set bits and shift the remainder
  always_comb begin
    columns = '0;
    for (int k = 0; k < DEC_WORD_W; k++) begin
      if (aligned[k]) begin
        columns = columns ^ cols[k];
      end
    end
    remainder = (bits >= len) ? '0 : ((crc << bits) & len_mask);
    next_crc  = (columns ^ remainder) & len_mask;
  end

  // Start from all ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc <= '0;
    end else if (init) begin
      crc <= len_mask;
    end else if (valid) begin
      crc <= next_crc;
    end
  end

endmodule
