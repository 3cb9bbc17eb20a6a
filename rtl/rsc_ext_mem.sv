// Extrinsic array of S banks

module rsc_ext_mem
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned DEPTH = 1025,
    parameter int unsigned STEPS = 1,
    localparam int unsigned WORD_W = EXT_OFF_W - 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [STEPS-1:0][S-1:0]                 req,
    input  logic [STEPS-1:0][S-1:0]                 we,
    input  logic [STEPS-1:0][S-1:0][    WORD_W-1:0] addr,
    input  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] wdata,
    input  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] wmask,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] rdata,
    output logic [STEPS-1:0][S-1:0][           1:0] parity_err
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  for (genvar b = 0; b < S; b++) begin : g_bank
    logic [STEPS-1:0] ram_req;
    logic [STEPS-1:0] ram_we;
    logic [STEPS-1:0][ADDR_W-1:0] ram_addr;
    logic [STEPS-1:0][EXT_PAIR_W-1:0] ram_wdata;
    logic [STEPS-1:0][EXT_PAIR_W-1:0] ram_wmask;
    logic [STEPS-1:0][EXT_PAIR_W-1:0] ram_rdata;
    logic [STEPS-1:0] rvalid;
    logic [STEPS-1:0][1:0] ram_parity_err;

    logic merge;
    logic [EXT_PAIR_W-1:0] merged_wdata;
    logic [EXT_PAIR_W-1:0] merged_wmask;

    // Merge two writes to one word into port A, because the macro has no conflict handling. The
    // second step's lanes win where the masks overlap.
    if (STEPS > 1) begin : g_merge
      assign merge = req[0][b] && we[0][b] && req[1][b] && we[1][b] && addr[0][b] == addr[1][b];
    end else begin : g_no_merge
      assign merge = 1'b0;
    end

    assign merged_wdata = (wdata[0][b] & ~wmask[STEPS-1][b]) |
        (wdata[STEPS-1][b] & wmask[STEPS-1][b]);
    assign merged_wmask = wmask[0][b] | wmask[STEPS-1][b];

    // Take each step's access on its own port
    always_comb begin
      for (int p = 0; p < STEPS; p++) begin
        ram_req[p]   = req[p][b] && !(merge && p > 0);
        ram_we[p]    = we[p][b];
        ram_addr[p]  = ADDR_W'(addr[p][b]);
        ram_wdata[p] = (merge && p == 0) ? merged_wdata : wdata[p][b];
        ram_wmask[p] = (merge && p == 0) ? merged_wmask : wmask[p][b];
      end
    end

    rsc_ram #(
        .DEPTH(DEPTH),
        .WIDTH(EXT_PAIR_W),
        .LANES(2),
        .PORTS(STEPS)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (ram_req),
        .we        (ram_we),
        .addr      (ram_addr),
        .wdata     (ram_wdata),
        .wmask     (ram_wmask),
        .rdata     (ram_rdata),
        .rvalid    (rvalid),
        .parity_err(ram_parity_err)
    );

    // Register the word and its parity result before they leave the array
    for (genvar p = 0; p < STEPS; p++) begin : g_port
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          parity_err[p][b] <= '0;
        end else begin
          parity_err[p][b] <= ram_parity_err[p];
        end
      end

      always_ff @(posedge clk) begin
        if (rvalid[p]) begin
          rdata[p][b] <= ram_rdata[p];
        end
      end
    end
  end

  // Address bits above the depth
  logic unused_addr;
  assign unused_addr = ^addr;

endmodule
