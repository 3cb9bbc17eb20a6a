// IHP SG13G2 SRAM macro 1024x64, simulation model

module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  rsc_sram_1p_model #(
      .DEPTH(1024),
      .WIDTH(64)
  ) u_core (
      .A_CLK(A_CLK),
      .A_MEN(A_MEN),
      .A_WEN(A_WEN),
      .A_REN(A_REN),
      .A_ADDR(A_ADDR),
      .A_DIN(A_DIN),
      .A_DLY(A_DLY),
      .A_DOUT(A_DOUT),
      .A_BM(A_BM),
      .A_BIST_CLK(A_BIST_CLK),
      .A_BIST_EN(A_BIST_EN),
      .A_BIST_MEN(A_BIST_MEN),
      .A_BIST_WEN(A_BIST_WEN),
      .A_BIST_REN(A_BIST_REN),
      .A_BIST_ADDR(A_BIST_ADDR),
      .A_BIST_DIN(A_BIST_DIN),
      .A_BIST_BM(A_BIST_BM)
  );

  // Flip one stored bit for parity error injection
  task automatic flip_bit(input int unsigned address, input int unsigned position);
    u_core.flip_bit(address, position);
  endtask

endmodule
