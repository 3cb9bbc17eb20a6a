// One IHP SG13G2 single-port SRAM macro

module rsc_ram_cell #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              men,
    input  logic              wen,
    input  logic              ren,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] din,
    input  logic [ WIDTH-1:0] bm,
    output logic [ WIDTH-1:0] dout
);

  // Tie the BIST port off and keep the recommended delay setting
  localparam logic DLY_DEFAULT = 1'b1;

  logic              bist_off;
  logic [ADDR_W-1:0] bist_addr;
  logic [ WIDTH-1:0] bist_data;

  assign bist_off  = 1'b0;
  assign bist_addr = '0;
  assign bist_data = '0;

`ifndef SYNTHESIS
  // Flip one stored bit for parity error injection
  task automatic flip_bit(input int unsigned address, input int unsigned position);
    g_macro.u_macro.flip_bit(address, position);
  endtask
`endif

  if (!((DEPTH == 64 && WIDTH == 64) || (DEPTH == 256 && (WIDTH == 48 || WIDTH == 64)) ||
        (DEPTH == 512 && WIDTH == 64) || (DEPTH == 1024 && (WIDTH == 8 || WIDTH == 16 || WIDTH == 64)) ||
        (DEPTH == 2048 && WIDTH == 64) || (DEPTH == 4096 && (WIDTH == 8 || WIDTH == 16)))) begin : g_unknown
    $error("rsc_ram_cell: no SRAM macro of %0d x %0d", DEPTH, WIDTH);
  end

  // Select the macro by size
  if (DEPTH == 64 && WIDTH == 64) begin : g_macro
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else if (DEPTH == 256 && WIDTH == 48) begin : g_macro
    RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_macro
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else if (DEPTH == 512 && WIDTH == 64) begin : g_macro
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else if (DEPTH == 1024 && WIDTH == 8) begin : g_macro
    RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else if (DEPTH == 1024 && WIDTH == 16) begin : g_macro
    RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else if (DEPTH == 1024 && WIDTH == 64) begin : g_macro
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else if (DEPTH == 2048 && WIDTH == 64) begin : g_macro
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else if (DEPTH == 4096 && WIDTH == 8) begin : g_macro
    RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end else begin : g_macro
    RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men),
        .A_WEN(wen),
        .A_REN(ren),
        .A_ADDR(addr),
        .A_DIN(din),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout),
        .A_BM(bm),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data)
    );
  end

endmodule
