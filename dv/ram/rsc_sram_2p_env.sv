// Dual-port macro model checks of port conflicts

module rsc_sram_2p_env #(
    parameter string LABEL = "model_conflicts",
    parameter int unsigned TRIALS = 200
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned DEPTH = 1024;
  localparam int unsigned WIDTH = 16;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              a_men;
  logic              a_wen;
  logic              a_ren;
  logic [ADDR_W-1:0] a_addr;
  logic [ WIDTH-1:0] a_din;
  logic [ WIDTH-1:0] a_bm;
  logic [ WIDTH-1:0] a_dout;
  logic              b_men;
  logic              b_wen;
  logic              b_ren;
  logic [ADDR_W-1:0] b_addr;
  logic [ WIDTH-1:0] b_din;
  logic [ WIDTH-1:0] b_bm;
  logic [ WIDTH-1:0] b_dout;

  RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (a_men),
      .A_WEN      (a_wen),
      .A_REN      (a_ren),
      .A_ADDR     (a_addr),
      .A_DIN      (a_din),
      .A_DLY      (1'b1),
      .A_DOUT     (a_dout),
      .A_BM       (a_bm),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk),
      .B_MEN      (b_men),
      .B_WEN      (b_wen),
      .B_REN      (b_ren),
      .B_ADDR     (b_addr),
      .B_DIN      (b_din),
      .B_DLY      (1'b1),
      .B_DOUT     (b_dout),
      .B_BM       (b_bm),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
  );

  int unsigned state;

  function automatic int unsigned draw(int unsigned bound);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return (bound == 0) ? state : state % bound;
  endfunction

  task automatic fail(input string text);
    $display("FAIL %s: %s", LABEL, text);
    errors++;
  endtask

  task automatic quiet();
    @(negedge clk);
    a_men = 1'b0;
    b_men = 1'b0;
  endtask

  // Write one whole word on one port
  task automatic write_word(input bit port_b, input int unsigned address,
                            input logic [WIDTH-1:0] data);
    @(negedge clk);
    a_men  = !port_b;
    a_wen  = 1'b1;
    a_ren  = 1'b0;
    a_addr = ADDR_W'(address);
    a_din  = data;
    a_bm   = '1;
    b_men  = port_b;
    b_wen  = 1'b1;
    b_ren  = 1'b0;
    b_addr = ADDR_W'(address);
    b_din  = data;
    b_bm   = '1;
  endtask

  // Read one word on port A and return it
  task automatic read_word(input int unsigned address, output logic [WIDTH-1:0] data);
    @(negedge clk);
    a_men  = 1'b1;
    a_wen  = 1'b0;
    a_ren  = 1'b1;
    a_addr = ADDR_W'(address);
    b_men  = 1'b0;
    quiet();
    data = a_dout;
  endtask

  initial begin
    int unsigned address;
    logic [WIDTH-1:0] old_word;
    logic [WIDTH-1:0] word_a;
    logic [WIDTH-1:0] word_b;
    logic [WIDTH-1:0] got;
    logic [WIDTH-1:0] seen;

    done   = 1'b0;
    errors = 0;
    a_men  = 1'b0;
    b_men  = 1'b0;
    state  = seed | 1;
    repeat (20) void'(draw(0));

    // A write pair to one word must leave neither port's word, and a read of a word that the
    // other port writes must return neither the old nor the new word
    $display("%s: %0d write pairs and read-write pairs on one word", LABEL, TRIALS);
    for (int unsigned n = 0; n < TRIALS; n++) begin
      address  = draw(DEPTH);
      old_word = WIDTH'(draw(0));
      word_a   = WIDTH'(draw(0));
      word_b   = WIDTH'(draw(0));
      write_word(n % 2 == 1, address, old_word);

      @(negedge clk);
      a_men  = 1'b1;
      a_wen  = 1'b1;
      a_ren  = 1'b0;
      a_addr = ADDR_W'(address);
      a_din  = word_a;
      a_bm   = '1;
      b_men  = 1'b1;
      b_wen  = 1'b1;
      b_ren  = 1'b0;
      b_addr = ADDR_W'(address);
      b_din  = word_b;
      b_bm   = '1;
      read_word(address, got);
      if (got === word_a || got === word_b) begin
        fail($sformatf("write pair to word %0d left %h intact", address, got));
      end

      write_word(1'b0, address, old_word);
      @(negedge clk);
      a_men  = 1'b1;
      a_wen  = 1'b0;
      a_ren  = 1'b1;
      a_addr = ADDR_W'(address);
      b_men  = 1'b1;
      b_wen  = 1'b1;
      b_ren  = 1'b0;
      b_addr = ADDR_W'(address);
      b_din  = word_b;
      b_bm   = '1;
      quiet();
      seen = a_dout;
      read_word(address, got);
      if (seen === old_word || seen === word_b) begin
        fail($sformatf("read of word %0d during a write on port B returned %h", address, seen));
      end
      if (got !== word_b) begin
        fail($sformatf(
             "word %0d holds %h after the write on port B, expected %h", address, got, word_b));
      end
    end

    $display("%s: %0d errors", LABEL, errors);
    done = 1'b1;
  end

endmodule
