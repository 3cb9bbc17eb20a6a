// RAM wrapper traffic and checks for one size

module rsc_ram_env #(
    parameter string LABEL = "ram",
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned LANES = 1,
    parameter string MAPPING = "size",
    parameter int unsigned MACROS = 0,
    parameter int unsigned OPS = 20000,
    parameter int unsigned INJECTIONS = 8
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LANE_W = WIDTH / LANES;
  localparam int unsigned STORE_W = WIDTH + LANES;

  logic              rst_n;
  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic [ WIDTH-1:0] rdata;
  logic              rvalid;
  logic [ LANES-1:0] parity_err;

  rsc_ram #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .LANES  (LANES),
      .MAPPING(MAPPING)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .we        (we),
      .addr      (addr),
      .wdata     (wdata),
      .wmask     (wmask),
      .rdata     (rdata),
      .rvalid    (rvalid),
      .parity_err(parity_err)
  );

  logic [WIDTH-1:0] shadow[DEPTH];
  int unsigned state;
  int unsigned reads_checked;

  // Expected response of the access issued one clock earlier
  logic expect_valid;
  logic [WIDTH-1:0] expect_data;
  logic [LANES-1:0] expect_err;

  // Draw the next number from a xorshift generator of our own, so runs repeat on any simulator
  function automatic int unsigned draw(int unsigned bound);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return (bound == 0) ? state : state % bound;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'(draw(0));
    end
    return word;
  endfunction

  // Write masks cover whole parity lanes
  function automatic logic [WIDTH-1:0] random_mask();
    logic [WIDTH-1:0] mask = '0;
    for (int l = 0; l < LANES; l++) begin
      if (draw(4) != 0) begin
        mask[l*LANE_W+:LANE_W] = '1;
      end
    end
    return mask;
  endfunction

  task automatic fail(input string text);
    $display("FAIL %s: %s", LABEL, text);
    errors++;
  endtask

  // Check the outputs for the previous access, then drive the next one
  task automatic check_response();
    if (rvalid !== expect_valid) begin
      fail($sformatf("rvalid %b, expected %b", rvalid, expect_valid));
    end else if (expect_valid) begin
      reads_checked++;
      if (rdata !== expect_data) begin
        fail($sformatf("rdata %h, expected %h", rdata, expect_data));
      end
      if (parity_err !== expect_err) begin
        fail($sformatf("parity_err %b, expected %b", parity_err, expect_err));
      end
    end else if (parity_err !== '0) begin
      fail($sformatf("parity_err %b without read data", parity_err));
    end
  endtask

  task automatic step(input logic do_req, input logic do_write, input int unsigned address,
                      input logic [WIDTH-1:0] data, input logic [WIDTH-1:0] mask,
                      input logic [LANES-1:0] err);
    @(negedge clk);
    if (rst_n) begin
      check_response();
    end
    req = do_req;
    we = do_write;
    addr = ADDR_W'(address);
    wdata = data;
    wmask = mask;
    expect_valid = do_req && !do_write;
    expect_data = shadow[address];
    expect_err = err;
    if (do_req && do_write) begin
      shadow[address] = (shadow[address] & ~mask) | (data & mask);
    end
  endtask

  // Drive random write fields while idle, which must not reach the array without req
  task automatic idle();
    step(1'b0, draw(2) != 0, draw(DEPTH), random_word(), random_mask(), '0);
  endtask

  task automatic write_word(input int unsigned address, input logic [WIDTH-1:0] data,
                            input logic [WIDTH-1:0] mask);
    step(1'b1, 1'b1, address, data, mask, '0);
  endtask

  task automatic read_word(input int unsigned address, input logic [LANES-1:0] err);
    step(1'b1, 1'b0, address, '0, '0, err);
  endtask

  // Flip one stored bit, then expect an error on exactly that word and lane
  task automatic inject(input int unsigned address, input int unsigned position);
    int unsigned lane = (position < WIDTH) ? position / LANE_W : position - WIDTH;
    $display("%s: flipping bit %0d of word %0d", LABEL, position, address);
    idle();
    u_ram.flip_bit(address, position);
    if (position < WIDTH) begin
      shadow[address][position] = ~shadow[address][position];
    end
    for (int unsigned a = 0; a < DEPTH; a++) begin
      read_word(a, (a == address) ? LANES'(1) << lane : '0);
    end

    // Rewrite the word to clear the error
    write_word(address, random_word(), '1);
    read_word(address, '0);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    check_response();
    rst_n = 1'b0;
    req = 1'b0;
    expect_valid = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (rvalid !== 1'b0) begin
        fail("rvalid asserted during reset");
      end
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned address;
    int unsigned position;
    int unsigned macros;

    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    expect_valid = 1'b0;
    rst_n = 1'b0;
    state = seed | 1;
    repeat (20) void'(draw(0));

    // Check the mapping, then leave reset and fill every word
    #1;
    macros = rsc_sram_model_pkg::count_under(rsc_sram_model_pkg::parent_scope($sformatf("%m")));
    $display("%s: %0d x %0d, %0d parity lanes, %0d SRAM macros", LABEL, DEPTH, WIDTH, LANES,
             macros);
    if (macros != MACROS) begin
      fail($sformatf("expected %0d SRAM macros", MACROS));
    end
    apply_reset(4);
    $display("%s: filling %0d words", LABEL, DEPTH);
    for (int unsigned a = 0; a < DEPTH; a++) begin
      write_word(a, random_word(), '1);
    end

    // Random reads and masked writes
    $display("%s: %0d random accesses", LABEL, OPS);
    for (int unsigned n = 0; n < OPS; n++) begin
      address = draw(DEPTH);
      case (draw(
          8
      ))
        0: idle();
        1, 2, 3: write_word(address, random_word(), random_mask());
        default: read_word(address, '0);
      endcase
      if (n == OPS / 2) begin
        $display("%s: reset in mid-traffic", LABEL);
        read_word(address, '0);
        apply_reset(3);
      end
    end

    // Contents survive the reset and read back in the first cycle after it
    $display("%s: reading back every word", LABEL);
    apply_reset(2);
    for (int unsigned a = 0; a < DEPTH; a++) begin
      read_word(a, '0);
    end

    // Flip random stored bits
    for (int unsigned n = 0; n < INJECTIONS; n++) begin
      address  = draw(DEPTH);
      position = draw(STORE_W);
      inject(address, position);
    end

    // Flip the top data bit and every parity bit
    inject(draw(DEPTH), WIDTH - 1);
    for (int unsigned l = 0; l < LANES; l++) begin
      inject(draw(DEPTH), WIDTH + l);
    end
    idle();
    idle();

    $display("%s: %0d reads checked, %0d errors", LABEL, reads_checked, errors);
    done = 1'b1;
  end

endmodule
