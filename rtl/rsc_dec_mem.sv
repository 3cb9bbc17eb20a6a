// Decision memory, two buffers of S banks

module rsc_dec_mem
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned DEPTH = 33,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Engine writes, each lane into its own bank
    input logic                         wr_buffer,
    input logic [S-1:0]                 wr_req,
    input logic [S-1:0][    ADDR_W-1:0] wr_addr,
    input logic [S-1:0][DEC_WORD_W-1:0] wr_data,

    // Packer reads of one bank in both buffers
    input  logic                  rd_req,
    input  logic                  rd_both,
    input  logic                  rd_buffer,
    input  logic [    LANE_W-1:0] rd_bank,
    input  logic [    ADDR_W-1:0] rd_addr,
    output logic [DEC_WORD_W-1:0] rd_data,
    output logic [DEC_WORD_W-1:0] rd_data_other,
    output logic                  rd_parity_err,
    output logic                  rd_parity_err_other
);

  localparam int unsigned BUFFERS = 2;

  logic [BUFFERS-1:0][S-1:0][DEC_WORD_W-1:0] bank_rdata;
  logic [BUFFERS-1:0][S-1:0] bank_parity_err;
  logic [LANE_W-1:0] rd_bank_q;
  logic rd_buffer_q;
  logic read_q;

  for (genvar x = 0; x < BUFFERS; x++) begin : g_buffer
    for (genvar b = 0; b < S; b++) begin : g_bank
      logic write;
      logic read;
      logic req;
      logic rvalid;
      logic [ADDR_W-1:0] addr;

      // Serve a write or a read. The decoder checker asserts that they never meet on one bank.
      assign write = wr_buffer == x[0] && wr_req[b];
      assign read  = rd_req && rd_bank == LANE_W'(b) && (rd_buffer == x[0] || rd_both);
      assign req   = write || read;
      assign addr  = write ? wr_addr[b] : rd_addr;

      rsc_ram #(
          .DEPTH  (DEPTH),
          .WIDTH  (DEC_WORD_W),
          .LANES  (1),
          .MAPPING("macro")
      ) u_ram (
          .clk       (clk),
          .rst_n     (rst_n),
          .req       (req),
          .we        (write),
          .addr      (addr),
          .wdata     (wr_data[b]),
          .wmask     ('1),
          .rdata     (bank_rdata[x][b]),
          .rvalid    (rvalid),
          .parity_err(bank_parity_err[x][b])
      );

      logic unused_bank;
      assign unused_bank = rvalid;
    end
  end

  // Select the bank read last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd_req;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req) begin
      rd_bank_q   <= rd_bank;
      rd_buffer_q <= rd_buffer;
    end
  end

  // Register the selected words and parity results before they leave the memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_parity_err       <= 1'b0;
      rd_parity_err_other <= 1'b0;
    end else begin
      rd_parity_err       <= read_q && bank_parity_err[rd_buffer_q][rd_bank_q];
      rd_parity_err_other <= read_q && bank_parity_err[!rd_buffer_q][rd_bank_q];
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rd_data       <= bank_rdata[rd_buffer_q][rd_bank_q];
      rd_data_other <= bank_rdata[!rd_buffer_q][rd_bank_q];
    end
  end

endmodule
