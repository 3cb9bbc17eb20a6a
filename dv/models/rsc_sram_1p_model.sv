// Single-port SRAM macro behaviour

module rsc_sram_1p_model #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              A_CLK,
    input  logic              A_MEN,
    input  logic              A_WEN,
    input  logic              A_REN,
    input  logic [ADDR_W-1:0] A_ADDR,
    input  logic [ WIDTH-1:0] A_DIN,
    input  logic              A_DLY,
    output logic [ WIDTH-1:0] A_DOUT,
    input  logic [ WIDTH-1:0] A_BM,
    input  logic              A_BIST_CLK,
    input  logic              A_BIST_EN,
    input  logic              A_BIST_MEN,
    input  logic              A_BIST_WEN,
    input  logic              A_BIST_REN,
    input  logic [ADDR_W-1:0] A_BIST_ADDR,
    input  logic [ WIDTH-1:0] A_BIST_DIN,
    input  logic [ WIDTH-1:0] A_BIST_BM
);

  logic [WIDTH-1:0] memory [DEPTH];
  logic [WIDTH-1:0] dout_q;
  logic [WIDTH-1:0] merged;

  // The BIST port is never driven by the design, so the model rejects it instead of muxing a second clock.
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0) begin
      $error("%m: A_BIST_EN must stay low");
    end
  end

  // Write with bit mask, read or write-through
  always_comb merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= merged;
      if (A_REN) begin
        dout_q <= merged;
      end
    end else if (A_MEN && A_REN) begin
      dout_q <= memory[A_ADDR];
    end
  end

  assign A_DOUT = dout_q;

  initial rsc_sram_model_pkg::instances.push_back($sformatf("%m"));

  // Flip one stored bit for parity error injection
  task automatic flip_bit(input int unsigned address, input int unsigned position);
    if (address >= DEPTH || position >= WIDTH) begin
      $fatal(1, "%m: no stored bit %0d of word %0d", position, address);
    end
    memory[address][position] = ~memory[address][position];
  endtask

  // Tie-offs the model does not use
  logic unused_pins;
  assign unused_pins = ^{A_DLY, A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR,
                         A_BIST_DIN, A_BIST_BM};

endmodule
