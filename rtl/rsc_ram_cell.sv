// One IHP SG13G2 SRAM macro

module rsc_ram_cell #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 16,
    parameter  int unsigned PORTS  = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                         clk,
    input  logic [PORTS-1:0]             men,
    input  logic [PORTS-1:0]             wen,
    input  logic [PORTS-1:0]             ren,
    input  logic [PORTS-1:0][ADDR_W-1:0] addr,
    input  logic [PORTS-1:0][ WIDTH-1:0] din,
    input  logic [PORTS-1:0][ WIDTH-1:0] bm,
    output logic [PORTS-1:0][ WIDTH-1:0] dout
);

  // Tie the BIST ports off and keep the recommended delay setting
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

  if (PORTS == 2 && !(DEPTH == 1024 && WIDTH == 16)) begin : g_unknown
    $error("rsc_ram_cell: no dual-port SRAM macro of %0d x %0d", DEPTH, WIDTH);
  end else if (PORTS == 1 && !((DEPTH == 64 && WIDTH == 64) ||
      (DEPTH == 256 && (WIDTH == 48 || WIDTH == 64)) || (DEPTH == 512 && WIDTH == 64) ||
      (DEPTH == 1024 && (WIDTH == 8 || WIDTH == 16 || WIDTH == 64)) ||
      (DEPTH == 2048 && WIDTH == 64) || (DEPTH == 4096 && (WIDTH == 8 || WIDTH == 16)))) begin : g_unknown
    $error("rsc_ram_cell: no SRAM macro of %0d x %0d", DEPTH, WIDTH);
  end else if (PORTS != 1 && PORTS != 2) begin : g_unknown
    $error("rsc_ram_cell: no SRAM macro with %0d ports", PORTS);
  end

  // Select the macro by ports and size
  if (PORTS == 2) begin : g_macro
    RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
        .A_BIST_CLK(bist_off),
        .A_BIST_EN(bist_off),
        .A_BIST_MEN(bist_off),
        .A_BIST_WEN(bist_off),
        .A_BIST_REN(bist_off),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN(bist_data),
        .A_BIST_BM(bist_data),
        .B_CLK(clk),
        .B_MEN(men[1]),
        .B_WEN(wen[1]),
        .B_REN(ren[1]),
        .B_ADDR(addr[1]),
        .B_DIN(din[1]),
        .B_DLY(DLY_DEFAULT),
        .B_DOUT(dout[1]),
        .B_BM(bm[1]),
        .B_BIST_CLK(bist_off),
        .B_BIST_EN(bist_off),
        .B_BIST_MEN(bist_off),
        .B_BIST_WEN(bist_off),
        .B_BIST_REN(bist_off),
        .B_BIST_ADDR(bist_addr),
        .B_BIST_DIN(bist_data),
        .B_BIST_BM(bist_data)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_macro
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
        .A_MEN(men[0]),
        .A_WEN(wen[0]),
        .A_REN(ren[0]),
        .A_ADDR(addr[0]),
        .A_DIN(din[0]),
        .A_DLY(DLY_DEFAULT),
        .A_DOUT(dout[0]),
        .A_BM(bm[0]),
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
