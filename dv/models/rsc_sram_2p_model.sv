// Dual-port SRAM macro behaviour

module rsc_sram_2p_model #(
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
    input  logic [ WIDTH-1:0] A_BIST_BM,
    input  logic              B_CLK,
    input  logic              B_MEN,
    input  logic              B_WEN,
    input  logic              B_REN,
    input  logic [ADDR_W-1:0] B_ADDR,
    input  logic [ WIDTH-1:0] B_DIN,
    input  logic              B_DLY,
    output logic [ WIDTH-1:0] B_DOUT,
    input  logic [ WIDTH-1:0] B_BM,
    input  logic              B_BIST_CLK,
    input  logic              B_BIST_EN,
    input  logic              B_BIST_MEN,
    input  logic              B_BIST_WEN,
    input  logic              B_BIST_REN,
    input  logic [ADDR_W-1:0] B_BIST_ADDR,
    input  logic [ WIDTH-1:0] B_BIST_DIN,
    input  logic [ WIDTH-1:0] B_BIST_BM
);

  logic [WIDTH-1:0] memory    [DEPTH];
  logic [WIDTH-1:0] a_dout_q;
  logic [WIDTH-1:0] b_dout_q;
  logic [WIDTH-1:0] a_merged;
  logic [WIDTH-1:0] b_merged;
  logic             a_write;
  logic             b_write;
  logic             a_read;
  logic             b_read;
  logic             same_word;

  // The BIST ports are never driven by the design, so the model rejects them instead of muxing
  // two more clocks
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0) begin
      $error("%m: A_BIST_EN must stay low");
    end
  end

  always @(posedge B_CLK) begin
    if (B_BIST_EN !== 1'b0) begin
      $error("%m: B_BIST_EN must stay low");
    end
  end

  // Decode both ports
  assign a_write = A_MEN && A_WEN;
  assign b_write = B_MEN && B_WEN;
  assign a_read = A_MEN && A_REN;
  assign b_read = B_MEN && B_REN;
  assign same_word = A_ADDR == B_ADDR;

  always_comb a_merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  always_comb b_merged = (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);

  // Take each port on its own clock. The macro has no conflict handling, so a write pair to one
  // word leaves every bit of it inverted from what port B alone would write, and a read of a word
  // written on the other port returns its old contents inverted.
  /* verilator lint_off PROCASSINIT */
  longint a_edge = -1;
  longint b_edge = -1;
  /* verilator lint_on PROCASSINIT */

  // Corrupt the word of a same-word pair. Only the port whose clock comes second in a time step
  // sees both edges, and its assignments come last, so they win over the plain ones.
  task automatic collide();
    if (a_write && b_write && same_word) begin
      memory[A_ADDR] <= ~((memory[A_ADDR] & ~A_BM & ~B_BM) | (A_DIN & A_BM & ~B_BM) |
                          (B_DIN & B_BM));
    end
    if (a_read && b_write && same_word) begin
      a_dout_q <= ~memory[A_ADDR];
    end
    if (b_read && a_write && same_word) begin
      b_dout_q <= ~memory[B_ADDR];
    end
  endtask

  // Note the time of each edge at once, so the other port's process can see it in the same time
  // step
  /* verilator lint_off MULTIDRIVEN */
  /* verilator lint_off BLKSEQ */
  always @(posedge A_CLK) begin
    a_edge = $time;
    if (a_write) begin
      memory[A_ADDR] <= a_merged;
    end
    if (a_read) begin
      a_dout_q <= a_write ? a_merged : memory[A_ADDR];
    end
    if (b_edge == a_edge) begin
      collide();
    end
  end

  always @(posedge B_CLK) begin
    b_edge = $time;
    if (b_write) begin
      memory[B_ADDR] <= b_merged;
    end
    if (b_read) begin
      b_dout_q <= b_write ? b_merged : memory[B_ADDR];
    end
    if (a_edge == b_edge) begin
      collide();
    end
  end
  /* verilator lint_on BLKSEQ */
  /* verilator lint_on MULTIDRIVEN */

  assign A_DOUT = a_dout_q;
  assign B_DOUT = b_dout_q;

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
                         A_BIST_DIN, A_BIST_BM, B_DLY, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN,
                         B_BIST_REN, B_BIST_ADDR, B_BIST_DIN, B_BIST_BM};

endmodule
