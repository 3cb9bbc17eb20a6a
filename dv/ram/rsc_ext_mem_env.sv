// Extrinsic array traffic and checks at two steps a clock

module rsc_ext_mem_env
  import rsc_pkg::*;
#(
    parameter string LABEL = "ext_mem",
    parameter int unsigned S = 2,
    parameter int unsigned DEPTH = 1025,
    parameter int unsigned MACROS = 0,
    parameter int unsigned OPS = 20000,
    parameter int unsigned INJECTIONS = 8
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned STEPS = 2;
  localparam int unsigned WORD_W = EXT_OFF_W - 1;
  localparam int unsigned LATENCY = 2;
  localparam int unsigned STORE_W = EXT_PAIR_W + 2;
  localparam logic [EXT_PAIR_W-1:0] LANE_MASK[2] = '{
      {LLR_W'(0), {LLR_W{1'b1}}},
      {{LLR_W{1'b1}}, LLR_W'(0)}
  };

  logic                                    rst_n;
  logic [STEPS-1:0][S-1:0]                 req;
  logic [STEPS-1:0][S-1:0]                 we;
  logic [STEPS-1:0][S-1:0][    WORD_W-1:0] addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] wmask;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] rdata;
  logic [STEPS-1:0][S-1:0][           1:0] parity_err;

  rsc_ext_mem #(
      .S    (S),
      .DEPTH(DEPTH),
      .STEPS(STEPS)
  ) u_mem (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .we        (we),
      .addr      (addr),
      .wdata     (wdata),
      .wmask     (wmask),
      .rdata     (rdata),
      .parity_err(parity_err)
  );

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_READ,
    OP_WRITE
  } op_e;

  // One access of a port and bank, with the response it must give
  typedef struct packed {
    op_e op;
    int unsigned address;
    logic [EXT_PAIR_W-1:0] data;
    logic [EXT_PAIR_W-1:0] mask;
    logic [1:0] err;
  } access_t;

  typedef access_t [STEPS-1:0][S-1:0] clock_t;

  logic [EXT_PAIR_W-1:0] shadow[S][DEPTH];
  int unsigned state;
  int unsigned reads_checked[STEPS];
  int unsigned merged_writes;
  int unsigned port_b_writes;
  clock_t pending[$];

  // Draw the next number from a xorshift generator of our own, so runs repeat on any simulator
  function automatic int unsigned draw(int unsigned bound);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return (bound == 0) ? state : state % bound;
  endfunction

  function automatic logic [EXT_PAIR_W-1:0] random_mask();
    case (draw(
        4
    ))
      0: return LANE_MASK[0];
      1: return LANE_MASK[1];
      default: return '1;
    endcase
  endfunction

  function automatic access_t quiet(int unsigned address);
    access_t access;
    access.op = OP_IDLE;
    access.address = address;
    access.data = EXT_PAIR_W'(draw(0));
    access.mask = random_mask();
    access.err = '0;
    return access;
  endfunction

  function automatic access_t read(int unsigned address, logic [1:0] err);
    access_t access = quiet(address);
    access.op  = OP_READ;
    access.err = err;
    return access;
  endfunction

  function automatic access_t write(int unsigned address, logic [EXT_PAIR_W-1:0] mask);
    access_t access = quiet(address);
    access.op   = OP_WRITE;
    access.mask = mask;
    return access;
  endfunction

  task automatic fail(input string text);
    $display("FAIL %s: %s", LABEL, text);
    errors++;
  endtask

  // Check the words and parity results of the clock issued LATENCY clocks earlier
  task automatic check_response();
    clock_t issued;
    if (pending.size() < LATENCY) begin
      return;
    end
    issued = pending.pop_front();
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        if (issued[p][b].op == OP_READ) begin
          reads_checked[p]++;
          if (rdata[p][b] !== issued[p][b].data) begin
            fail($sformatf(
                 "port %0d bank %0d word %0d: rdata %h, expected %h",
                 p,
                 b,
                 issued[p][b].address,
                 rdata[p][b],
                 issued[p][b].data
                 ));
          end
        end
        if (parity_err[p][b] !== issued[p][b].err) begin
          fail($sformatf(
               "port %0d bank %0d word %0d: parity_err %b, expected %b",
               p,
               b,
               issued[p][b].address,
               parity_err[p][b],
               issued[p][b].err
               ));
        end
      end
    end
  endtask

  // Drive one clock. Reads see the words as they were before this clock's writes, and a
  // same-word write pair lands as one merged write.
  task automatic step(input clock_t accesses);
    clock_t issued = accesses;
    @(negedge clk);
    if (rst_n) begin
      check_response();
    end
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        req[p][b] = accesses[p][b].op != OP_IDLE;
        we[p][b] = accesses[p][b].op != OP_READ;
        addr[p][b] = WORD_W'(accesses[p][b].address);
        wdata[p][b] = accesses[p][b].data;
        wmask[p][b] = accesses[p][b].mask;
        if (accesses[p][b].op == OP_READ) begin
          issued[p][b].data = shadow[b][accesses[p][b].address];
        end
      end
    end
    for (int b = 0; b < S; b++) begin
      if (accesses[0][b].op == OP_WRITE && accesses[1][b].op == OP_WRITE &&
          accesses[0][b].address == accesses[1][b].address) begin
        merged_writes++;
      end
      if (accesses[1][b].op == OP_WRITE) begin
        port_b_writes++;
      end
      for (int p = 0; p < STEPS; p++) begin
        if (accesses[p][b].op == OP_WRITE) begin
          shadow[b][accesses[p][b].address] =
              (shadow[b][accesses[p][b].address] & ~accesses[p][b].mask) |
              (accesses[p][b].data & accesses[p][b].mask);
        end
      end
    end
    pending.push_back(issued);
  endtask

  // Random traffic: a write pair to one word, or independent accesses on both ports that never
  // touch a word written on the other port
  task automatic random_step();
    clock_t accesses;
    for (int b = 0; b < S; b++) begin
      if (draw(4) == 0) begin
        int unsigned address = draw(DEPTH);
        int unsigned lane = draw(2);
        accesses[0][b] = write(address, LANE_MASK[lane]);
        accesses[1][b] = write(address, LANE_MASK[1-lane]);
      end else begin
        for (int p = 0; p < STEPS; p++) begin
          case (draw(
              8
          ))
            0: accesses[p][b] = quiet(draw(DEPTH));
            1, 2, 3: accesses[p][b] = write(draw(DEPTH), random_mask());
            default: accesses[p][b] = read(draw(DEPTH), '0);
          endcase
        end
        if (accesses[0][b].address == accesses[1][b].address &&
            (accesses[0][b].op == OP_WRITE || accesses[1][b].op == OP_WRITE) &&
            !(accesses[0][b].op == OP_WRITE && accesses[1][b].op == OP_WRITE &&
              (accesses[0][b].mask & accesses[1][b].mask) == '0)) begin
          accesses[1][b].address = (accesses[1][b].address + 1) % DEPTH;
        end
      end
    end
    step(accesses);
  endtask

  task automatic idle();
    clock_t accesses;
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        accesses[p][b] = quiet(draw(DEPTH));
      end
    end
    step(accesses);
  endtask

  // Fill every word of every bank, lane 0 through port A and lane 1 through port B
  task automatic fill();
    clock_t accesses;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      for (int b = 0; b < S; b++) begin
        accesses[0][b] = write(a, LANE_MASK[0]);
        accesses[1][b] = write(a, LANE_MASK[1]);
      end
      step(accesses);
    end
  endtask

  // Read one word of one bank on both ports and every other bank idle
  task automatic read_both(input int unsigned bank, input int unsigned address,
                           input logic [1:0] err);
    clock_t accesses;
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        accesses[p][b] = (b == bank) ? read(address, err) : quiet(draw(DEPTH));
      end
    end
    step(accesses);
  endtask

  // Flip from inside a generate loop, so each call reaches its own bank instance
  event flip_now;
  int unsigned flip_bank;
  int unsigned flip_address;
  int unsigned flip_position;

  for (genvar b = 0; b < S; b++) begin : g_flip
    always @(flip_now) begin
      if (flip_bank == b) begin
        u_mem.g_bank[b].u_ram.flip_bit(flip_address, flip_position);
      end
    end
  end

  // Flip one stored bit, expect an error in its lane on both ports, then rewrite the word as a
  // merged pair
  task automatic inject(input int unsigned bank, input int unsigned address,
                        input int unsigned position);
    int unsigned lane = (position < EXT_PAIR_W) ? position / LLR_W : position - EXT_PAIR_W;
    clock_t accesses;
    $display("%s: flipping bit %0d of word %0d in bank %0d", LABEL, position, address, bank);
    idle();
    flip_bank = bank;
    flip_address = address;
    flip_position = position;
    ->flip_now;
    #1;
    if (position < EXT_PAIR_W) begin
      shadow[bank][address][position] = ~shadow[bank][address][position];
    end
    read_both(bank, (address + 1) % DEPTH, '0);
    read_both(bank, address, 2'(1) << lane);
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        accesses[p][b] = (b == bank) ? write(address, LANE_MASK[p]) : quiet(draw(DEPTH));
      end
    end
    step(accesses);
    read_both(bank, address, '0);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    req   = '0;
    repeat (cycles) begin
      @(negedge clk);
      if (parity_err !== '0) begin
        fail("parity_err asserted during reset");
      end
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned macros;

    done = 1'b0;
    errors = 0;
    reads_checked = '{0, 0};
    merged_writes = 0;
    port_b_writes = 0;
    req = '0;
    we = '0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    rst_n = 1'b0;
    state = seed | 1;
    repeat (20) void'(draw(0));

    #1;
    macros = rsc_sram_model_pkg::count_under(rsc_sram_model_pkg::parent_scope($sformatf("%m")));
    $display("%s: %0d banks of %0d words, two ports, %0d SRAM macros", LABEL, S, DEPTH, macros);
    if (macros != MACROS) begin
      fail($sformatf("expected %0d SRAM macros", MACROS));
    end
    apply_reset(4);
    $display("%s: filling every word as merged lane pairs", LABEL);
    fill();

    $display("%s: %0d random clocks", LABEL, OPS);
    for (int unsigned n = 0; n < OPS; n++) begin
      random_step();
    end

    // Flip random stored bits, then the top data bit and both parity bits
    for (int unsigned n = 0; n < INJECTIONS; n++) begin
      inject(draw(S), draw(DEPTH), draw(STORE_W));
    end
    inject(draw(S), DEPTH - 1, EXT_PAIR_W - 1);
    inject(draw(S), draw(DEPTH), EXT_PAIR_W);
    inject(draw(S), draw(DEPTH), EXT_PAIR_W + 1);
    repeat (LATENCY + 1) idle();

    if (merged_writes == 0 || port_b_writes == 0) begin
      fail("no merged write pair or no write on port B");
    end
    $display("%s: %0d reads checked on port A, %0d on port B, %0d merged write pairs, %0d errors",
             LABEL, reads_checked[0], reads_checked[1], merged_writes, errors);
    done = 1'b1;
  end

endmodule
