// Dual-port RAM wrapper traffic and checks for one size

module rsc_ram_dual_env #(
    parameter string LABEL = "dual",
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned LANES = 1,
    parameter int unsigned MACROS = 0,
    parameter int unsigned OPS = 20000,
    parameter int unsigned INJECTIONS = 8
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LANE_W = WIDTH / LANES;
  localparam int unsigned STORE_W = WIDTH + LANES;

  logic                         rst_n;
  logic [PORTS-1:0]             req;
  logic [PORTS-1:0]             we;
  logic [PORTS-1:0][ADDR_W-1:0] addr;
  logic [PORTS-1:0][ WIDTH-1:0] wdata;
  logic [PORTS-1:0][ WIDTH-1:0] wmask;
  logic [PORTS-1:0][ WIDTH-1:0] rdata;
  logic [PORTS-1:0]             rvalid;
  logic [PORTS-1:0][ LANES-1:0] parity_err;

  rsc_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .LANES(LANES),
      .PORTS(PORTS)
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

  typedef enum int unsigned {
    OP_IDLE,
    OP_READ,
    OP_WRITE
  } op_e;

  logic [WIDTH-1:0] shadow[DEPTH];
  int unsigned state;
  int unsigned reads_checked[PORTS];
  int unsigned same_word_reads;

  // Expected response of the accesses issued one clock earlier
  logic [PORTS-1:0] expect_valid;
  logic [PORTS-1:0][WIDTH-1:0] expect_data;
  logic [PORTS-1:0][LANES-1:0] expect_err;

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

  // Check both ports' outputs for the previous accesses
  task automatic check_response();
    for (int p = 0; p < PORTS; p++) begin
      if (rvalid[p] !== expect_valid[p]) begin
        fail($sformatf("port %0d rvalid %b, expected %b", p, rvalid[p], expect_valid[p]));
      end else if (expect_valid[p]) begin
        reads_checked[p]++;
        if (rdata[p] !== expect_data[p]) begin
          fail($sformatf("port %0d rdata %h, expected %h", p, rdata[p], expect_data[p]));
        end
        if (parity_err[p] !== expect_err[p]) begin
          fail($sformatf("port %0d parity_err %b, expected %b", p, parity_err[p], expect_err[p]));
        end
      end else if (parity_err[p] !== '0) begin
        fail($sformatf("port %0d parity_err %b without read data", p, parity_err[p]));
      end
    end
  endtask

  // Drive one access on each port. Reads see the words as they were before this clock's writes.
  task automatic step(input op_e op[PORTS], input int unsigned address[PORTS],
                      input logic [WIDTH-1:0] data[PORTS], input logic [WIDTH-1:0] mask[PORTS],
                      input logic [LANES-1:0] err[PORTS]);
    @(negedge clk);
    if (rst_n) begin
      check_response();
    end
    for (int p = 0; p < PORTS; p++) begin
      req[p] = op[p] != OP_IDLE;
      we[p] = (op[p] == OP_WRITE) || (op[p] == OP_IDLE && draw(2) != 0);
      addr[p] = ADDR_W'(address[p]);
      wdata[p] = data[p];
      wmask[p] = mask[p];
      expect_valid[p] = op[p] == OP_READ;
      expect_data[p] = shadow[address[p]];
      expect_err[p] = err[p];
    end
    if (op[0] == OP_READ && op[1] == OP_READ && address[0] == address[1]) begin
      same_word_reads++;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (op[p] == OP_WRITE) begin
        shadow[address[p]] = (shadow[address[p]] & ~mask[p]) | (data[p] & mask[p]);
      end
    end
  endtask

  // Random accesses on both ports, never a word written on one port and touched on the other
  task automatic random_step();
    op_e op[PORTS];
    int unsigned address[PORTS];
    logic [WIDTH-1:0] data[PORTS];
    logic [WIDTH-1:0] mask[PORTS];
    logic [LANES-1:0] err[PORTS];
    for (int p = 0; p < PORTS; p++) begin
      case (draw(
          8
      ))
        0: op[p] = OP_IDLE;
        1, 2, 3: op[p] = OP_WRITE;
        default: op[p] = OP_READ;
      endcase
      address[p] = draw(DEPTH);
      data[p] = random_word();
      mask[p] = random_mask();
      err[p] = '0;
    end

    // Read the same word on both ports now and then
    if (draw(8) == 0) begin
      op[0] = OP_READ;
      op[1] = OP_READ;
      address[1] = address[0];
    end
    if (address[0] == address[1] && (op[0] == OP_WRITE || op[1] == OP_WRITE)) begin
      address[1] = (address[1] + 1 + draw(DEPTH - 1)) % DEPTH;
    end
    step(op, address, data, mask, err);
  endtask

  task automatic idle();
    op_e op[PORTS];
    int unsigned address[PORTS];
    logic [WIDTH-1:0] data[PORTS];
    logic [WIDTH-1:0] mask[PORTS];
    logic [LANES-1:0] err[PORTS];
    for (int p = 0; p < PORTS; p++) begin
      op[p] = OP_IDLE;
      address[p] = draw(DEPTH);
      data[p] = random_word();
      mask[p] = random_mask();
      err[p] = '0;
    end
    step(op, address, data, mask, err);
  endtask

  // Fill two words per clock, one on each port
  task automatic fill();
    op_e op[PORTS];
    int unsigned address[PORTS];
    logic [WIDTH-1:0] data[PORTS];
    logic [WIDTH-1:0] mask[PORTS];
    logic [LANES-1:0] err[PORTS];
    for (int unsigned a = 0; a < DEPTH; a += PORTS) begin
      for (int p = 0; p < PORTS; p++) begin
        op[p] = (a + p < DEPTH) ? OP_WRITE : OP_IDLE;
        address[p] = (a + p) % DEPTH;
        data[p] = random_word();
        mask[p] = '1;
        err[p] = '0;
      end
      step(op, address, data, mask, err);
    end
  endtask

  // Read every word on both ports, port B from the top down, with an error expected at one word
  task automatic sweep(input int unsigned bad_address, input logic [LANES-1:0] bad_lanes);
    op_e op[PORTS];
    int unsigned address[PORTS];
    logic [WIDTH-1:0] data[PORTS];
    logic [WIDTH-1:0] mask[PORTS];
    logic [LANES-1:0] err[PORTS];
    for (int unsigned a = 0; a < DEPTH; a++) begin
      for (int p = 0; p < PORTS; p++) begin
        op[p] = OP_READ;
        address[p] = (p == 0) ? a : DEPTH - 1 - a;
        data[p] = '0;
        mask[p] = '0;
        err[p] = (address[p] == bad_address) ? bad_lanes : '0;
      end
      step(op, address, data, mask, err);
    end
  endtask

  // Flip one stored bit, then expect an error on exactly that word and lane on both ports
  task automatic inject(input int unsigned address, input int unsigned position);
    int unsigned lane = (position < WIDTH) ? position / LANE_W : position - WIDTH;
    op_e op[PORTS];
    int unsigned where[PORTS];
    logic [WIDTH-1:0] data[PORTS];
    logic [WIDTH-1:0] mask[PORTS];
    logic [LANES-1:0] err[PORTS];
    $display("%s: flipping bit %0d of word %0d", LABEL, position, address);
    idle();
    u_ram.flip_bit(address, position);
    if (position < WIDTH) begin
      shadow[address][position] = ~shadow[address][position];
    end
    sweep(address, LANES'(1) << lane);

    // Rewrite the word on port B to clear the error, then read it on port A
    op = '{OP_IDLE, OP_WRITE};
    where = '{(address + 1) % DEPTH, address};
    data = '{random_word(), random_word()};
    mask = '{'0, '1};
    err = '{'0, '0};
    step(op, where, data, mask, err);
    op = '{OP_READ, OP_IDLE};
    where = '{address, address};
    step(op, where, data, mask, err);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    check_response();
    rst_n = 1'b0;
    req = '0;
    expect_valid = '0;
    repeat (cycles) begin
      @(negedge clk);
      if (rvalid !== '0) begin
        fail("rvalid asserted during reset");
      end
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned macros;

    done = 1'b0;
    errors = 0;
    reads_checked = '{0, 0};
    same_word_reads = 0;
    req = '0;
    we = '0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    expect_valid = '0;
    rst_n = 1'b0;
    state = seed | 1;
    repeat (20) void'(draw(0));

    // Check the mapping, then leave reset and fill every word
    #1;
    macros = rsc_sram_model_pkg::count_under(rsc_sram_model_pkg::parent_scope($sformatf("%m")));
    $display("%s: %0d x %0d, %0d parity lanes, two ports, %0d SRAM macros", LABEL, DEPTH, WIDTH,
             LANES, macros);
    if (macros != MACROS) begin
      fail($sformatf("expected %0d SRAM macros", MACROS));
    end
    apply_reset(4);
    $display("%s: filling %0d words through both ports", LABEL, DEPTH);
    fill();

    // Random reads and masked writes on both ports
    $display("%s: %0d random clocks", LABEL, OPS);
    for (int unsigned n = 0; n < OPS; n++) begin
      random_step();
      if (n == OPS / 2) begin
        $display("%s: reset in mid-traffic", LABEL);
        apply_reset(3);
      end
    end

    // Contents survive the reset
    $display("%s: reading back every word on both ports", LABEL);
    apply_reset(2);
    sweep(DEPTH, '0);

    // Flip random stored bits, then the top data bit and every parity bit
    for (int unsigned n = 0; n < INJECTIONS; n++) begin
      inject(draw(DEPTH), draw(STORE_W));
    end
    inject(draw(DEPTH), WIDTH - 1);
    for (int unsigned l = 0; l < LANES; l++) begin
      inject(draw(DEPTH), WIDTH + l);
    end
    idle();
    idle();

    if (same_word_reads == 0) begin
      fail("no word was read on both ports in one clock");
    end
    $display("%s: %0d reads checked on port A, %0d on port B, %0d same-word reads, %0d errors",
             LABEL, reads_checked[0], reads_checked[1], same_word_reads, errors);
    done = 1'b1;
  end

endmodule
