// CRC column matrix derivation

module rsc_crc_derive
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     check,
    input logic                     start,
    input crc_len_e                 crc_len,
    input logic     [CRC_MAX_W-1:0] crc_poly,

    output logic      last_step,
    output logic      done,
    output crc_cols_t cols
);

  localparam int unsigned COLS_PER_STEP = 8;
  localparam int unsigned STEPS = CRC_COLS / COLS_PER_STEP;
  localparam int unsigned STEP_COUNT_W = $clog2(STEPS);

  typedef logic [CRC_MAX_W-1:0] column_t;

  logic running;
  logic [STEP_COUNT_W-1:0] step;
  column_t chain;
  column_t len_mask;
  column_t top_bit;
  column_t poly_masked;
  column_t [COLS_PER_STEP-1:0] step_cols;

  // Multiply a column by x modulo the polynomial, keeping only the low L bits
  function automatic column_t xtime(column_t column, column_t mask, column_t top, column_t poly);
    return ((column << 1) & mask) ^ (((column & top) != '0) ? poly : '0);
  endfunction

  // Decode the length into a mask and top bit
  always_comb begin
    case (crc_len)
      CRC_16: begin
        len_mask = 32'h0000_FFFF;
        top_bit  = 32'h0000_8000;
      end
      CRC_24: begin
        len_mask = 32'h00FF_FFFF;
        top_bit  = 32'h0080_0000;
      end
      CRC_32: begin
        len_mask = 32'hFFFF_FFFF;
        top_bit  = 32'h8000_0000;
      end
      default: begin
        len_mask = '0;
        top_bit  = '0;
      end
    endcase
    poly_masked = crc_poly & len_mask;
  end

  // Compute this step's eight columns, from column 63 down
  always_comb begin
    column_t column;
    column = (step == '0) ? poly_masked : xtime(chain, len_mask, top_bit, poly_masked);
    for (int i = 0; i < COLS_PER_STEP; i++) begin
      step_cols[i] = column;
      column = xtime(column, len_mask, top_bit, poly_masked);
    end
  end

  assign last_step = running && (step == STEP_COUNT_W'(STEPS - 1));

  // Restart on every check, which also clears done ahead of a set by a running derivation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      step    <= '0;
      done    <= 1'b0;
    end else if (check) begin
      running <= start;
      step    <= '0;
      done    <= 1'b0;
    end else if (running) begin
      step <= step + STEP_COUNT_W'(1);
      if (last_step) begin
        running <= 1'b0;
        done    <= 1'b1;
      end
    end
  end

  // Write the step's columns into their group of the matrix
  always_ff @(posedge clk) begin
    if (running && !check) begin
      chain <= step_cols[COLS_PER_STEP-1];
      for (int g = 0; g < STEPS; g++) begin
        if (step == STEP_COUNT_W'(STEPS - 1 - g)) begin
          for (int i = 0; i < COLS_PER_STEP; i++) begin
            cols[g*COLS_PER_STEP+COLS_PER_STEP-1-i] <= step_cols[i];
          end
        end
      end
    end
  end

endmodule
