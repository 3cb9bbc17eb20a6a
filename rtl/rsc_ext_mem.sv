// Extrinsic array of S banks

module rsc_ext_mem
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned DEPTH = 1025,
    localparam int unsigned WORD_W = EXT_OFF_W - 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [S-1:0]                 req,
    input  logic [S-1:0]                 we,
    input  logic [S-1:0][    WORD_W-1:0] addr,
    input  logic [S-1:0][EXT_PAIR_W-1:0] wdata,
    input  logic [S-1:0][EXT_PAIR_W-1:0] wmask,
    output logic [S-1:0][EXT_PAIR_W-1:0] rdata,
    output logic [S-1:0][           1:0] parity_err
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  for (genvar b = 0; b < S; b++) begin : g_bank
    logic rvalid;
    logic [EXT_PAIR_W-1:0] ram_rdata;
    logic [1:0] ram_parity_err;

    rsc_ram #(
        .DEPTH(DEPTH),
        .WIDTH(EXT_PAIR_W),
        .LANES(2)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (req[b]),
        .we        (we[b]),
        .addr      (ADDR_W'(addr[b])),
        .wdata     (wdata[b]),
        .wmask     (wmask[b]),
        .rdata     (ram_rdata),
        .rvalid    (rvalid),
        .parity_err(ram_parity_err)
    );

    // Register the word and its parity result before they leave the array
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        parity_err[b] <= '0;
      end else begin
        parity_err[b] <= ram_parity_err;
      end
    end

    always_ff @(posedge clk) begin
      if (rvalid) begin
        rdata[b] <= ram_rdata;
      end
    end

    // Address bits above the depth
    logic unused_bank;
    assign unused_bank = ^addr[b];
  end

endmodule
