// Inner half schedule testbench

module rsc_inner_sched_tb;
  import rsc_pkg::*;
  import rsc_tb_util_pkg::*;

  parameter int unsigned S = 8;
  parameter int unsigned STEPS = 1;

  localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1;
  localparam int unsigned WORD_W = EXT_OFF_W - 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned WARMUP = TB_DEPTH;
  localparam int unsigned ENGINE_DELAY = 37;
  localparam int unsigned FLUSH_CLOCKS = (TB_DEPTH - 1 + STEPS - 1) / STEPS;
  localparam int unsigned N_CASE_MAX = 4096;

  logic clk;
  logic rst_n = 1'b0;

  longint unsigned cycle;

  rsc_tb_clock u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Half control
  logic start = 1'b0;
  logic kill = 1'b0;
  logic first_iter;
  logic known_starts;
  logic [HALF_ID_W-1:0] half_id = '0;
  slot_derived_t der;
  logic signed [SHIFT_W-1:0] start_shift;
  logic [W_W-1:0] start_offset;
  logic done;
  logic [N_W-1:0] corrected;

  logic [STEPS-1:0] llr_req;
  logic [STEPS-1:0][W_W-1:0] llr_offset;
  llr_t [STEPS-1:0][S-1:0] llr_data;
  logic [STEPS-1:0][S-1:0] llr_parity_err;
  logic [STEPS-1:0][S-1:0] o2i_req;
  logic [STEPS-1:0][WORD_W-1:0] o2i_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_rdata;
  logic [STEPS-1:0][S-1:0][1:0] o2i_parity_err;
  logic [STEPS-1:0][S-1:0] i2o_req;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] i2o_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wmask;
  logic [STEPS-1:0][S-1:0] ord_req;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] ord_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] ord_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] ord_wmask;
  logic [S-1:0][STEPS-1:0] step_valid;
  logic [S-1:0][STEPS-1:0] step_first;
  logic [S-1:0][STEPS-1:0] step_known;
  logic [S-1:0][STEPS-1:0] step_last;
  logic [S-1:0][STEPS-1:0] step_end;
  logic [S-1:0] step_flush;
  llr_t [S-1:0][STEPS-1:0] step_a;
  llr_t [S-1:0][STEPS-1:0] step_b;
  logic [S-1:0][STEPS-1:0][SISO_TAG_W-1:0] step_tag;
  logic [S-1:0][STEPS-1:0] res_valid;
  logic [S-1:0][STEPS-1:0][SISO_TAG_W-1:0] res_tag;
  logic [S-1:0][STEPS-1:0] res_hard;
  logic [S-1:0][STEPS-1:0] res_hard_m;
  llr_t [S-1:0][STEPS-1:0] res_ext;
  logic [S-1:0][STEPS-1:0] own_valid;
  logic [S-1:0][STEPS-1:0] own_hard_m;
  logic parity_err;
  mem_id_e parity_mem;
  logic [AXI_ADDR_W-1:0] parity_addr;

  rsc_inner_sched #(
      .S    (S),
      .STEPS(STEPS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .kill          (kill),
      .first_iter    (first_iter),
      .known_starts  (known_starts),
      .half_id       (half_id),
      .der           (der),
      .start_shift   (start_shift),
      .start_offset  (start_offset),
      .done          (done),
      .corrected     (corrected),
      .llr_req       (llr_req),
      .llr_offset    (llr_offset),
      .llr_data      (llr_data),
      .llr_parity_err(llr_parity_err),
      .o2i_req       (o2i_req),
      .o2i_addr      (o2i_addr),
      .o2i_rdata     (o2i_rdata),
      .o2i_parity_err(o2i_parity_err),
      .i2o_req       (i2o_req),
      .i2o_addr      (i2o_addr),
      .i2o_wdata     (i2o_wdata),
      .i2o_wmask     (i2o_wmask),
      .ord_req       (ord_req),
      .ord_addr      (ord_addr),
      .ord_wdata     (ord_wdata),
      .ord_wmask     (ord_wmask),
      .step_valid    (step_valid),
      .step_first    (step_first),
      .step_known    (step_known),
      .step_last     (step_last),
      .step_end      (step_end),
      .step_flush    (step_flush),
      .step_a        (step_a),
      .step_b        (step_b),
      .step_tag      (step_tag),
      .res_valid     (res_valid),
      .res_tag       (res_tag),
      .res_hard      (res_hard),
      .res_hard_m    (res_hard_m),
      .res_ext       (res_ext),
      .own_valid     (own_valid),
      .own_hard_m    (own_hard_m),
      .parity_err    (parity_err),
      .parity_mem    (parity_mem),
      .parity_addr   (parity_addr)
  );

  // Case under test
  int n;
  int w;
  int f1;
  int f2;
  int perm[N_CASE_MAX];
  int chan[N_CASE_MAX];
  int o2i[N_CASE_MAX];
  int i2o[N_CASE_MAX];
  int i2o_writes[N_CASE_MAX];
  int ord[N_CASE_MAX];
  int ord_writes[N_CASE_MAX];
  int errors;
  int case_errors;
  int expected_corrected;

  function automatic int qpp(int index);
    return qpp_position(index, n, f1, f2);
  endfunction

  function automatic int clip_llr(int value);
    return (value > 31) ? 31 : (value < -31) ? -31 : value;
  endfunction

  task automatic fail(string text);
    case_errors++;
    if (case_errors <= 8) $display("FAIL: %s", text);
  endtask

  // Parity fault to place on one read of a half
  typedef enum int {
    FAULT_NONE,
    FAULT_FRAME,
    FAULT_O2I
  } fault_e;

  fault_e fault_kind = FAULT_NONE;
  int fault_port;
  int fault_bank;
  longint unsigned fault_cycle;
  longint unsigned fault_issued;
  logic [AXI_ADDR_W-1:0] fault_addr;
  logic fault_done = 1'b0;

  // Frame store and E_o2i, data two clocks after the request as the stores give it
  llr_t [STEPS-1:0][S-1:0] llr_stage;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_stage;
  logic [STEPS-1:0][S-1:0] llr_error_stage;
  logic [STEPS-1:0][S-1:0][1:0] o2i_error_stage;

  always_ff @(posedge clk) begin
    llr_error_stage <= '0;
    o2i_error_stage <= '0;
    if (fault_kind != FAULT_NONE && !fault_done && cycle >= fault_cycle) begin
      if (fault_kind == FAULT_FRAME && llr_req[fault_port]) begin
        fault_bank = $urandom_range(S - 1);
        llr_error_stage[fault_port][fault_bank] <= 1'b1;
        fault_addr <= (AXI_ADDR_W'(fault_bank) << PAR_WORD_W) | AXI_ADDR_W'(llr_offset[fault_port]);
        fault_issued <= cycle;
        fault_done <= 1'b1;
      end else if (fault_kind == FAULT_O2I && o2i_req[fault_port] != '0) begin
        for (int b = S - 1; b >= 0; b--) begin
          if (o2i_req[fault_port][b]) fault_bank = b;
        end
        o2i_error_stage[fault_port][fault_bank] <= 2'b11;
        fault_addr <= (AXI_ADDR_W'(fault_bank) << PAR_WORD_W) | AXI_ADDR_W'(o2i_addr[fault_port]);
        fault_issued <= cycle;
        fault_done <= 1'b1;
      end
    end
    llr_parity_err <= llr_error_stage;
    o2i_parity_err <= o2i_error_stage;
    for (int k = 0; k < STEPS; k++) begin
      for (int b = 0; b < S; b++) begin
        int index;
        index = b * w + int'(llr_offset[k]);
        llr_stage[k][b] <= (llr_req[k] && index < n) ? llr_t'(chan[index]) : llr_t'(0);
        o2i_stage[k][b] <= '0;
        if (o2i_req[k][b]) begin
          int low;
          low = b * w + 2 * int'(o2i_addr[k]);
          o2i_stage[k][b] <= {llr_t'((low + 1 < (b + 1) * w) ? o2i[low+1] : 0), llr_t'(o2i[low])};
        end
      end
    end
    llr_data  <= llr_stage;
    o2i_rdata <= o2i_stage;
  end

  // Take the writes of both ports, a pair word may get one value from each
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
          index = b * w + 2 * int'(ord_addr[k][b]) + half;
          if (ord_req[k][b] && ord_wmask[k][b][half*LLR_W]) begin
            ord[index] = int'(llr_t'(ord_wdata[k][b][half*LLR_W+:LLR_W]));
            ord_writes[index]++;
          end
        end
      end
    end
  end

  // Engine stand-in: results leave a fixed delay after their steps, packed from result 0, with
  // the channel value as the extrinsic and a random output decision
  typedef struct packed {
    logic valid;
    logic [SISO_TAG_W-1:0] tag;
    llr_t ext;
    logic hard;
    logic hard_m;
  } result_t;

  result_t [S-1:0][STEPS-1:0] delay_line[ENGINE_DELAY];

  always_ff @(posedge clk) begin
    result_t [S-1:0][STEPS-1:0] entry;
    entry = '0;
    for (int t = 0; t < S; t++) begin
      int slot;
      slot = 0;
      for (int k = 0; k < STEPS; k++) begin
        if (step_valid[t][k]) begin
          entry[t][slot].valid = 1'b1;
          entry[t][slot].tag = step_tag[t][k];
          entry[t][slot].ext = step_b[t][k];
          entry[t][slot].hard = 1'($urandom_range(1));
          entry[t][slot].hard_m = 1'($urandom_range(1));
          slot++;
        end
      end
    end
    delay_line[0] <= entry;
    for (int d = 1; d < ENGINE_DELAY; d++) delay_line[d] <= delay_line[d-1];
  end

  always_comb begin
    for (int t = 0; t < S; t++) begin
      for (int r = 0; r < STEPS; r++) begin
        result_t result;
        result = delay_line[ENGINE_DELAY-1][t][r];
        res_valid[t][r] = result.valid;
        res_tag[t][r] = result.tag;
        res_ext[t][r] = result.ext;
        res_hard[t][r] = result.hard;
        res_hard_m[t][r] = result.hard_m;
      end
    end
  end

  // Count the expected corrected bits from the results of owned steps
  always @(posedge clk) begin
    for (int t = 0; t < S; t++) begin
      for (int r = 0; r < STEPS; r++) begin
        inner_tag_t tag;
        tag = res_tag[t][r];
        if (res_valid[t][r] && tag.owned && tag.half_id == half_id) begin
          expected_corrected += int'(res_hard[t][r] != tag.chan_hard);
        end
      end
    end
  end

  // Follow each lane's step stream against the positions of the Decoding algorithm document
  int next_pos[S];
  int first_pos[S];
  int last_pos[S];
  int flushes[S];
  int clock_index;
  logic checking = 1'b0;

  int parity_reports;

  always @(posedge clk) begin
    if (checking) begin
      if (parity_err) begin
        parity_reports++;
        if (!fault_done || cycle != fault_issued + 3) begin
          fail($sformatf("parity error reported in cycle %0d", cycle));
        end else if (parity_mem != ((fault_kind == FAULT_FRAME) ? MEM_FRAME : MEM_EXT_O2I) ||
                     parity_addr != fault_addr) begin
          fail($sformatf(
               "parity error names memory %0d address %0h, expected %0h",
               parity_mem,
               parity_addr,
               fault_addr
               ));
        end
      end
      if (fault_done && cycle >= fault_issued + 3 && step_valid != '0) begin
        fail($sformatf("step presented in cycle %0d after the failing read", cycle));
      end
      for (int t = 0; t < S; t++) begin
        if (step_flush[t]) begin
          flushes[t]++;
          if (step_valid[t] != '0) fail($sformatf("lane %0d has a step on a flush clock", t));
        end
        for (int k = 0; k < STEPS; k++) begin
          if (step_valid[t][k]) begin
            inner_tag_t tag;
            int i;
            int j;
            int target;
            int expected_a;
            i = next_pos[t];
            j = i - t * w;
            tag = step_tag[t][k];
            target = qpp(i);
            expected_a = first_iter ? 0 : o2i[target];
            if (i > last_pos[t]) begin
              fail($sformatf("lane %0d has a step past position %0d", t, last_pos[t]));
            end else if ((j + int'(WARMUP)) % int'(STEPS) != k) begin
              fail($sformatf("lane %0d position %0d on step %0d of a clock", t, i, k));
            end else if (int'(step_b[t][k]) != chan[i] || int'(step_a[t][k]) != expected_a) begin
              fail($sformatf(
                   "lane %0d position %0d: a %0d b %0d, expected %0d %0d",
                   t,
                   i,
                   step_a[t][k],
                   step_b[t][k],
                   expected_a,
                   chan[i]
                   ));
            end else if (step_first[t][k] != (i == first_pos[t]) ||
                         step_known[t][k] != (i == first_pos[t] && (known_starts || i == 0)) ||
                         step_last[t][k] != (i == n - 1) || step_end[t][k] != (i == last_pos[t])) begin
              fail($sformatf(
                   "lane %0d position %0d: flags first %0b known %0b last %0b end %0b",
                   t,
                   i,
                   step_first[t][k],
                   step_known[t][k],
                   step_last[t][k],
                   step_end[t][k]
                   ));
            end else if (tag.owned != (j >= 0 && j < w) || tag.final_step != (j == w - 1) ||
                         tag.chan_hard != (chan[i] < 0) || tag.half_id != half_id ||
                         (known_starts && j < w && (int'(tag.bank) != t || int'(tag.offset) != j)) ||
                         (!known_starts && (int'(tag.bank) != target / w ||
                                            int'(tag.offset) != target % w))) begin
              fail($sformatf("lane %0d position %0d: tag fields", t, i));
            end
            next_pos[t]++;
          end
        end
      end
      clock_index++;
    end
  end

  // Run one half and check the stream, the writes and the counts
  task automatic run_half(input bit zero_priors, input bit known, input fault_e fault,
                          input int port);
    int j_start;
    int shift_value;
    int timeout;

    case_errors = 0;
    expected_corrected = 0;
    first_iter = zero_priors;
    known_starts = known;
    half_id = half_id + 1'b1;
    for (int i = 0; i < n; i++) begin
      chan[i] = $urandom_range(62) - 31;
      o2i[i] = $urandom_range(62) - 31;
      i2o_writes[i] = 0;
      ord_writes[i] = 0;
    end
    for (int t = 0; t < S; t++) begin
      first_pos[t] = known ? t * w : ((t * w - int'(WARMUP) < 0) ? 0 : t * w - int'(WARMUP));
      last_pos[t]  = (t * w + w + int'(WARMUP) - 1 > n - 1) ? n - 1 : t * w + w + int'(WARMUP) - 1;
      next_pos[t]  = first_pos[t];
      flushes[t]   = 0;
    end

    // Local offset -32 as segment shift and offset
    shift_value = 0;
    j_start = -int'(WARMUP);
    while (j_start < 0) begin
      j_start += w;
      shift_value--;
    end
    start_shift = SHIFT_W'(shift_value);
    start_offset = W_W'(j_start);

    parity_reports = 0;
    fault_done = 1'b0;
    fault_kind = fault;
    fault_port = port;
    fault_cycle = cycle + 4 + longint'($urandom_range((w + (known ? 32 : 64)) / STEPS));
    @(negedge clk);
    start = 1'b1;
    checking = 1'b1;
    clock_index = 0;
    @(negedge clk);
    start   = 1'b0;
    timeout = 0;

    // Kill the half a few clocks after a parity report, as the iteration control does
    if (fault != FAULT_NONE) begin
      while (!fault_done && timeout < 4 * w + 400) begin
        @(negedge clk);
        timeout++;
      end
      repeat (5) @(negedge clk);
      kill = 1'b1;
      @(negedge clk);
      kill = 1'b0;
      repeat (FLUSH_CLOCKS + ENGINE_DELAY + 4) @(negedge clk);
      checking   = 1'b0;
      fault_kind = FAULT_NONE;
      if (!fault_done || parity_reports != 1) begin
        fail($sformatf("%0d parity reports", parity_reports));
      end
      if (done) fail("done after a kill");
      return;
    end

    while (!done && timeout < 4 * w + 400) begin
      @(negedge clk);
      timeout++;
    end
    if (!done) fail("no done");
    repeat (FLUSH_CLOCKS + 4) @(negedge clk);
    checking = 1'b0;
    if (parity_reports != 0) fail("parity error without a fault");

    // Every lane delivered its window and the end lane its flush
    for (int t = 0; t < S; t++) begin
      if (next_pos[t] != last_pos[t] + 1) begin
        fail($sformatf(
             "lane %0d stopped at position %0d, expected %0d", t, next_pos[t], last_pos[t] + 1));
      end
      if (flushes[t] != ((last_pos[t] == n - 1) ? int'(FLUSH_CLOCKS) : 0)) begin
        fail($sformatf("lane %0d had %0d flush clocks", t, flushes[t]));
      end
    end

    // Every owned position written once with its own result
    for (int i = 0; i < n; i++) begin
      if (known) begin
        if (ord_writes[i] != 1 || ord[i] != chan[i] || i2o_writes[i] != 0) begin
          fail($sformatf(
               "E_o2i entry %0d written %0d times with %0d, expected %0d",
               i,
               ord_writes[i],
               ord[i],
               chan[i]
               ));
        end
      end else begin
        if (i2o_writes[perm[i]] != 1 || i2o[perm[i]] != chan[i] || ord_writes[i] != 0) begin
          fail($sformatf(
               "E_i2o entry %0d written %0d times with %0d, expected %0d",
               perm[i],
               i2o_writes[perm[i]],
               i2o[perm[i]],
               chan[i]
               ));
        end
      end
    end
    if (int'(corrected) != expected_corrected) begin
      fail($sformatf("corrected %0d, expected %0d", corrected, expected_corrected));
    end
  endtask

  // Slot values of the Decoding algorithm document, section Slot derivations
  task automatic derive();
    der = qpp_slot_values(S, n, w, f1, f2, int'(WARMUP));
  endtask

  initial begin
    // Permutation polynomials with S dividing N, W odd and even, W below the warm-up
    automatic int case_n[5] = '{136, 144, 520, 2104, 400};
    automatic int case_f1[5] = '{9, 5, 7, 3, 13};
    automatic int case_f2[5] = '{34, 12, 130, 526, 20};
    int cases;
    void'(plusarg_seed());

    errors = 0;
    cases  = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int c = 0; c < 5; c++) begin
      n  = case_n[c];
      f1 = case_f1[c];
      f2 = case_f2[c];
      if (n % S != 0) continue;
      w = n / S;
      for (int i = 0; i < n; i++) begin
        perm[i] = qpp(i);
        i2o_writes[i] = 0;
      end
      for (int i = 0; i < n; i++) i2o_writes[perm[i]]++;
      for (int i = 0; i < n; i++) begin
        if (i2o_writes[i] != 1) begin
          $display("FAIL: f1 %0d f2 %0d give no permutation of N = %0d", f1, f2, n);
          $finish;
        end
      end
      derive();
      for (int mode = 0; mode < 3 + 2 * STEPS; mode++) begin
        fault_e fault;
        int port;
        fault = (mode < 3) ? FAULT_NONE : (mode < 3 + STEPS) ? FAULT_FRAME : FAULT_O2I;
        port  = (mode - 3) % STEPS;
        run_half(mode != 1 && fault != FAULT_O2I, mode == 2, fault, port);
        cases++;
        errors += case_errors;
        $display(
            "case %0d: N %0d W %0d, %s, %0d mismatches", cases, n, w,
            (mode == 0) ? "zero priors" : (mode == 1) ? "priors from E_o2i" : (mode == 2) ? "known starts" : $sformatf
            ("%s parity error on port %0d", (fault == FAULT_FRAME) ? "frame" : "E_o2i", port),
            case_errors);
      end
    end

    report_cases(cases, errors);
    $finish;
  end

endmodule
