// Correction pass testbench

module rsc_inner_pass_tb;
  import rsc_pkg::*;
  import rsc_tb_util_pkg::*;

  parameter int unsigned S = 8;
  parameter int unsigned STEPS = 1;

  localparam int unsigned WORD_W = EXT_OFF_W - 1;
  localparam int unsigned WARMUP = TB_DEPTH;
  localparam int unsigned N_CASE_MAX = 4096;

  logic clk;
  logic rst_n = 1'b0;

  longint unsigned cycle;

  rsc_tb_clock u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  logic load = 1'b0;
  logic start = 1'b0;
  logic kill = 1'b0;
  trellis_t trellis;
  slot_derived_t der;
  logic done;
  logic [S-1:0][STEPS-1:0] own_valid = '0;
  logic [S-1:0][STEPS-1:0] own_hard_m = '0;
  logic [STEPS-1:0][S-1:0] o2i_req;
  logic [STEPS-1:0][WORD_W-1:0] o2i_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_rdata;
  logic [STEPS-1:0][S-1:0][1:0] o2i_parity_err;
  logic [STEPS-1:0][S-1:0] i2o_req;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] i2o_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wmask;
  logic parity_err;
  mem_id_e parity_mem;
  logic [AXI_ADDR_W-1:0] parity_addr;

  rsc_inner_pass #(
      .S    (S),
      .STEPS(STEPS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (load),
      .start         (start),
      .kill          (kill),
      .trellis       (trellis),
      .der           (der),
      .done          (done),
      .own_valid     (own_valid),
      .own_hard_m    (own_hard_m),
      .o2i_req       (o2i_req),
      .o2i_addr      (o2i_addr),
      .o2i_rdata     (o2i_rdata),
      .o2i_parity_err(o2i_parity_err),
      .i2o_req       (i2o_req),
      .i2o_addr      (i2o_addr),
      .i2o_wdata     (i2o_wdata),
      .i2o_wmask     (i2o_wmask),
      .parity_err    (parity_err),
      .parity_mem    (parity_mem),
      .parity_addr   (parity_addr)
  );

  // Case under test
  int n;
  int w;
  int f1;
  int f2;
  int nu;
  int feedback;
  int forward;
  int o2i[N_CASE_MAX];
  int i2o[N_CASE_MAX];
  int i2o_writes[N_CASE_MAX];
  int hard[N_CASE_MAX];
  int errors;
  int case_errors;

  function automatic int qpp(int index);
    return qpp_position(index, n, f1, f2);
  endfunction

  task automatic fail(string text);
    case_errors++;
    if (case_errors <= 8) $display("FAIL: %s", text);
  endtask

  // Register taps of the code, bit i - 1 of the state holding the register input i steps back
  function automatic int taps(int state, int poly);
    int result;
    result = 0;
    for (int i = 1; i <= nu; i++) begin
      if (((poly >> i) & 1) != 0) result ^= (state >> (i - 1)) & 1;
    end
    return result;
  endfunction

  function automatic int next_state(int state, int m);
    int s;
    s = m ^ taps(state, feedback);
    return ((state << 1) | s) & ((1 << nu) - 1);
  endfunction

  // Zero-output edge of the Decoding algorithm document, as {input bit, end state}
  function automatic int zero_edge(int state);
    int s;
    s = taps(state, forward);
    return ((s ^ taps(state, feedback)) << 8) | (((state << 1) | s) & ((1 << nu) - 1));
  endfunction

  // Edge table in shift-register numbering, predecessor j of q being (q >> 1) | (j << (nu - 1))
  task automatic build_trellis();
    trellis = '0;
    trellis.valid = 1'b1;
    trellis.nu = NU_W'(nu);
    for (int q = 0; q < (1 << nu); q++) begin
      for (int j = 0; j < 2; j++) begin
        int p;
        int s;
        p = (q >> 1) | (j << (nu - 1));
        s = q & 1;
        trellis.lab_m[q][j] = 1'(s ^ taps(p, feedback));
        trellis.lab_c[q][j][0] = 1'(s ^ taps(p, forward));
      end
    end
  endtask

  // Slot values of the Decoding algorithm document, section Slot derivations
  task automatic derive();
    der = qpp_slot_values(S, n, w, f1, f2, int'(WARMUP));
  endtask

  // Parity fault on one read of the pass
  logic fault_wanted = 1'b0;
  logic fault_done = 1'b0;
  int fault_port;
  int fault_bank;
  longint unsigned fault_cycle;
  longint unsigned fault_issued;
  logic [AXI_ADDR_W-1:0] fault_addr;

  // E_o2i in inner order, data two clocks after the request as the array gives it
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_stage;
  logic [STEPS-1:0][S-1:0][1:0] error_stage;

  always_ff @(posedge clk) begin
    error_stage <= '0;
    if (fault_wanted && !fault_done && cycle >= fault_cycle && o2i_req[fault_port] != '0) begin
      fault_bank = $urandom_range(S - 1);
      error_stage[fault_port][fault_bank] <= 2'b11;
      fault_addr <= (AXI_ADDR_W'(fault_bank) << PAR_WORD_W) | AXI_ADDR_W'(o2i_addr[fault_port]);
      fault_issued <= cycle;
      fault_done <= 1'b1;
    end
    o2i_parity_err <= error_stage;
    for (int k = 0; k < STEPS; k++) begin
      for (int b = 0; b < S; b++) begin
        o2i_stage[k][b] <= '0;
        if (o2i_req[k][b]) begin
          int low;
          low = b * w + 2 * int'(o2i_addr[k]);
          o2i_stage[k][b] <= {llr_t'((low + 1 < (b + 1) * w) ? o2i[low+1] : 0), llr_t'(o2i[low])};
        end
      end
    end
    o2i_rdata <= o2i_stage;
  end

  // Follow the parity reports and the writes of a failing read
  int parity_reports;

  always @(posedge clk) begin
    if (parity_err) begin
      parity_reports++;
      if (!fault_done || cycle != fault_issued + 3 || parity_mem != MEM_EXT_O2I ||
          parity_addr != fault_addr) begin
        fail(
            $sformatf(
            "parity error in cycle %0d names memory %0d address %0h", cycle, parity_mem, parity_addr
            ));
      end
    end
    if (fault_done && cycle == fault_issued + 3 && i2o_req != '0) begin
      fail($sformatf("E_i2o write in cycle %0d from the failing read", cycle));
    end
  end

  // Take the writes of both ports
  always @(posedge clk) begin
    for (int k = 0; k < STEPS; k++) begin
      for (int b = 0; b < S; b++) begin
        for (int half = 0; half < 2; half++) begin
          int index;
          index = b * w + 2 * int'(i2o_addr[k][b]) + half;
          if (i2o_req[k][b] && i2o_wmask[k][b][half*LLR_W]) begin
            i2o[index] = int'(llr_t'(i2o_wdata[k][b][half*LLR_W+:LLR_W]));
            i2o_writes[index]++;
          end
        end
      end
    end
  end

  // Run one half: decisions in step order with random gaps and pairings, then the pass
  task automatic run_case(input bit fault, input int port);
    int given[S];
    int boundary[S];
    int timeout;
    int phi[S];

    case_errors = 0;
    for (int i = 0; i < n; i++) begin
      o2i[i] = $urandom_range(62) - 31;
      hard[i] = $urandom_range(1);
      i2o_writes[i] = 0;
    end

    @(negedge clk);
    load = 1'b1;
    @(negedge clk);
    load = 1'b0;
    for (int t = 0; t < S; t++) given[t] = 0;
    while (1) begin
      bit pending;
      pending = 1'b0;
      own_valid = '0;
      own_hard_m = '0;
      for (int t = 0; t < S; t++) begin
        int count;
        count = $urandom_range(STEPS);
        for (int r = 0; r < count && given[t] < w; r++) begin
          own_valid[t][r]  = 1'b1;
          own_hard_m[t][r] = 1'(hard[t*w+given[t]]);
          given[t]++;
        end
        if (given[t] < w) pending = 1'b1;
      end
      @(negedge clk);
      if (!pending) break;
    end
    own_valid  = '0;
    own_hard_m = '0;
    repeat (2) @(negedge clk);
    parity_reports = 0;
    fault_done = 1'b0;
    fault_wanted = fault;
    fault_port = port;
    fault_cycle = cycle + 2 + longint'($urandom_range(w / STEPS - 2));
    start = 1'b1;
    @(negedge clk);
    start   = 1'b0;
    timeout = 0;

    // Kill the half a few clocks after the parity report
    if (fault) begin
      while (!fault_done && timeout < 2 * w + 200) begin
        @(negedge clk);
        timeout++;
      end
      repeat (5) @(negedge clk);
      kill = 1'b1;
      @(negedge clk);
      kill = 1'b0;
      repeat (2 * w / STEPS + 10) @(negedge clk);
      fault_wanted = 1'b0;
      if (!fault_done || parity_reports != 1) fail($sformatf("%0d parity reports", parity_reports));
      return;
    end

    while (!done && timeout < 2 * w + 200) begin
      @(negedge clk);
      timeout++;
    end
    if (!done) fail("no done");
    repeat (4) @(negedge clk);
    if (parity_reports != 0) fail("parity error without a fault");

    // Boundary states from the decisions, Phi_W walked state by state
    boundary[0] = 0;
    for (int t = 1; t < S; t++) begin
      int end_state;
      int x;
      end_state = 0;
      for (int j = 0; j < w; j++) end_state = next_state(end_state, hard[(t-1)*w+j]);
      x = boundary[t-1];
      for (int j = 0; j < w; j++) x = zero_edge(x) & 'hff;
      boundary[t] = end_state ^ x;
    end

    // Each lane's values negated along the zero-output walk from its boundary
    for (int t = 0; t < S; t++) begin
      int state;
      state = boundary[t];
      for (int j = 0; j < w; j++) begin
        int edge_taken;
        int expected;
        int target;
        edge_taken = zero_edge(state);
        expected = ((edge_taken >> 8) != 0) ? -o2i[t*w+j] : o2i[t*w+j];
        state = edge_taken & 'hff;
        target = qpp(t * w + j);
        if (i2o_writes[target] != 1 || i2o[target] != expected) begin
          fail($sformatf(
               "lane %0d offset %0d: E_i2o entry %0d written %0d times with %0d, %0d expected",
               t,
               j,
               target,
               i2o_writes[target],
               i2o[target],
               expected
               ));
        end
      end
    end
  endtask

  initial begin
    automatic int case_n[4] = '{136, 144, 520, 2104};
    automatic int case_f1[4] = '{9, 5, 7, 3};
    automatic int case_f2[4] = '{34, 12, 130, 526};
    // General codes as feedback and forward taps, bit i for D^i
    automatic int code_nu[3] = '{2, 3, 4};
    automatic int code_feedback[3] = '{'b111, 'b1101, 'b11001};
    automatic int code_forward[3] = '{'b101, 'b1011, 'b10111};
    int cases;
    void'(plusarg_seed());

    errors = 0;
    cases  = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int c = 0; c < 4; c++) begin
      n  = case_n[c];
      f1 = case_f1[c];
      f2 = case_f2[c];
      if (n % S != 0) continue;
      w = n / S;
      derive();
      for (int code = 0; code < 3; code++) begin
        nu = code_nu[code];
        feedback = code_feedback[code];
        forward = code_forward[code];
        build_trellis();
        for (int fault = 0; fault <= STEPS; fault++) begin
          run_case(fault != 0, fault - 1);
          cases++;
          errors += case_errors;
          $display("case %0d: N %0d W %0d, code of %0d states, %s, %0d mismatches", cases, n, w,
                   1 << nu, (fault == 0) ? "clean" : $sformatf
                   ("parity error on port %0d", fault - 1), case_errors);
        end
      end
    end

    report_cases(cases, errors);
    $finish;
  end

endmodule
