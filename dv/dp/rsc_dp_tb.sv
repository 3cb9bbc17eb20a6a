// Decode datapath testbench

module rsc_dp_tb;
  import rsc_pkg::*;

  parameter int unsigned S = 8;
  parameter int unsigned STEPS = 1;

  localparam int unsigned MAX_N = N_MAX;
  localparam int unsigned MEM_LATENCY = 40;
  localparam int unsigned WATCHDOG_SLACK = 5_000;
  localparam int unsigned WATCHDOG_HALF = 200;
  localparam int unsigned WATCHDOG_FACTOR = 4;

  // Error log address fields of the interface specification
  localparam int unsigned ERR_BANK_LSB = 16;
  localparam int unsigned ERR_BUFFER_LSB = 20;
  localparam int unsigned DEC_FLIP_WORD = 1;
  localparam int unsigned PASS_FLIP_WORD = 3;
  localparam int unsigned I2O_FLIP_WORD = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  rsc_job_if job ();
  rsc_llr_rd_if #(
      .S    (S),
      .STEPS(STEPS)
  ) llr ();
  rsc_axi_wr_if dma ();

  rsc_decoder #(
      .S    (S),
      .STEPS(STEPS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .llr  (llr),
      .dma  (dma)
  );

  // Test options
  string dir;
  int unsigned seed = 1;
  int flip_iteration = 0;
  int flip_lane = 0;
  int bus_error_beat = -1;
  int abort_cycle = -1;
  int abort_iteration = 0;
  int abort_outer_iteration = 0;
  int abort_delay = 0;
  int dec_flip_iteration = 0;
  bit dec_flip_other = 1'b0;
  int i2o_flip_iteration = 0;
  int expect_iters = -1;
  int data_ready_period = 0;
  int pass_abort_delay = -1;
  bit pass_flip = 1'b0;
  bit kill_parity = 1'b0;
  int kill_parity_count = 0;
  mem_id_e exp_err_mem = MEM_FRAME;
  logic [AXI_ADDR_W-1:0] exp_err_addr = '0;
  int jobs = 1;
  string gen_args;
  int errors = 0;

  // Expected values from the model
  slot_cfg_t cfg;
  slot_derived_t der;
  crc_cols_t crc_cols;
  trellis_t outer_trellis;
  trellis_t inner_trellis;
  logic [ITER_W-1:0] max_iter;
  logic [1:0] stop_mask;
  int exp_iters;
  int exp_status;
  int exp_corrected;
  int n;
  int w;
  int k;
  llr_t chan[MAX_N];
  int info_bits;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("FAIL: %s", text);
    end
  endtask

  function automatic string file_name(input string leaf);
    return {dir, "/", leaf};
  endfunction

  task automatic read_config();
    int fd;
    logic [127:0] value[$];
    logic [127:0] item;
    int index;
    fd = $fopen(file_name("tb_cfg.txt"), "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", file_name("tb_cfg.txt"));
      $finish;
    end
    while ($fscanf(
        fd, "%h", item
    ) == 1) begin
      value.push_back(item);
    end
    $fclose(fd);
    if (value.size() != 20 + 5 * S + CRC_COLS) begin
      $display("FAIL: tb_cfg.txt has %0d values, the build has S = %0d", value.size(), S);
      $finish;
    end
    cfg = '0;
    der = '0;
    cfg.k = K_W'(value[0]);
    cfg.punct_period = 4'(value[1]);
    cfg.punct_mask = 16'(value[2]);
    cfg.crc_len = crc_len_e'(value[3]);
    cfg.crc_poly = 32'(value[4]);
    cfg.scale = SCALE_W'(value[5]);
    cfg.algorithm = algorithm_e'(value[6]);
    der.valid = 1'b1;
    der.s_divides_n = 1'b1;
    der.n = N_W'(value[7]);
    der.w = W_W'(value[8]);
    der.qpp_off_pi = W_W'(value[9]);
    der.qpp_off_delta = W_W'(value[10]);
    der.qpp_bank_dd = BANK_W'(value[11]);
    der.qpp_off_dd = W_W'(value[12]);
    max_iter = ITER_W'(value[13]);
    stop_mask = 2'(value[14]);
    outer_trellis = trellis_t'(value[15]);
    inner_trellis = trellis_t'(value[16]);
    exp_iters = int'(value[17]);
    exp_status = int'(value[18]);
    exp_corrected = int'(value[19]);
    index = 20;
    for (int t = 0; t < S; t++) der.qpp_bank_pi[t] = BANK_W'(value[index+t]);
    index += S;
    for (int t = 0; t < S; t++) der.qpp_bank_delta[t] = BANK_W'(value[index+t]);
    index += S;
    for (int t = 0; t < S; t++) der.rd_step[t] = STEP_W'(value[index+t]);
    index += S;
    for (int t = 0; t < S; t++) der.rd_phase[t] = 4'(value[index+t]);
    index += S;
    for (int t = 0; t < S; t++) der.own_step[t] = STEP_W'(value[index+t]);
    index += S;
    for (int c = 0; c < CRC_COLS; c++) crc_cols[c] = CRC_MAX_W'(value[index+c]);
    n = int'(der.n);
    w = int'(der.w);
    k = int'(cfg.k);
    case (cfg.crc_len)
      CRC_16:  info_bits = k - 16;
      CRC_24:  info_bits = k - 24;
      CRC_32:  info_bits = k - 32;
      default: info_bits = k;
    endcase
  endtask

  task automatic read_values(input string leaf, output int values[$]);
    int fd;
    int item;
    values = {};
    fd = $fopen(file_name(leaf), "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", file_name(leaf)));
      return;
    end
    while ($fscanf(
        fd, "%d", item
    ) == 1) begin
      values.push_back(item);
    end
    $fclose(fd);
  endtask

  // Frame store with two clocks of read latency, one read per port
  logic flip_frame;
  logic [STEPS-1:0] store_valid;
  logic [STEPS-1:0] store_parity_err;
  llr_t [STEPS-1:0][S-1:0] store_llr;

  always_ff @(posedge clk) begin
    store_valid <= llr.rd_en;
    store_parity_err <= '0;

    // Fail the reads issued in the clock of a stop kill, which the decoder must discard
    if (kill_parity && rst_n && job.stop && llr.rd_en[0] && dut.feed_kill) begin
      store_parity_err[0] <= 1'b1;
      kill_parity_count   <= kill_parity_count + 1;
    end

    for (int p = 0; p < STEPS; p++) begin
      if (llr.rd_en[p]) begin
        for (int b = 0; b < S; b++) begin
          store_llr[p][b] <= chan[b*w+int'(llr.rd_offset[p])];
        end
      end
    end

    llr.rd_valid <= store_valid;
    llr.rd_parity_err <= store_parity_err;
    llr.rd_err_bank <= '0;
    llr.rd_llr <= store_llr;
  end

  assign llr.rec_valid = 1'b1;
  assign llr.rec = '0;

  // AXI write sink with latency
  typedef struct {
    longint unsigned addr;
    int len;
  } burst_t;

  burst_t bursts[$];
  longint unsigned resp_due[$];
  logic [1:0] resp_code[$];
  logic [63:0] memory[longint unsigned];
  int beat_index = 0;
  int beats_total = 0;
  longint unsigned bus_error_addr = 0;
  int outstanding = 0;
  longint unsigned cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    dma.req_ready <= ($urandom_range(3) != 0);

    // Accept write data in three clocks of four, or once a period on average when asked
    dma.data_ready <= (data_ready_period > 0) ? ($urandom_range(
        data_ready_period - 1
    ) == 0) : ($urandom_range(
        3
    ) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && dma.req_valid && dma.req_ready) begin
      burst_t item;
      item.addr = dma.req_addr;
      item.len  = int'(dma.req_len) + 1;
      if ((dma.req_addr & 64'hfff) + 64'(item.len * 8) > 64'h1000) begin
        fail($sformatf("burst at %h of %0d beats crosses 4 KB", dma.req_addr, item.len));
      end
      bursts.push_back(item);
      outstanding++;
      if (outstanding > 2) begin
        fail("more than two bursts outstanding");
      end
    end
    if (rst_n && dma.data_valid && dma.data_ready) begin
      if (bursts.size() == 0) begin
        fail("write data without a burst");
      end else begin
        longint unsigned word;
        word = (bursts[0].addr >> 3) + longint'(beat_index);
        if (dma.data_strb == 8'hff) begin
          memory[word] = dma.data;
        end else if (dma.data_strb != 8'h00) begin
          fail("partial write strobe");
        end
        if (dma.data_last != (beat_index == bursts[0].len - 1)) begin
          fail("wlast at the wrong beat");
        end
        beats_total++;
        if (beat_index == bursts[0].len - 1) begin
          beat_index = 0;
          resp_due.push_back(cycle + MEM_LATENCY);
          resp_code.push_back(
              (bus_error_beat >= 0 && beats_total > bus_error_beat) ?
                              AXI_RESP_SLVERR : AXI_RESP_OKAY);
          if (bus_error_beat >= 0 && beats_total > bus_error_beat) begin
            bus_error_beat = -1;
            bus_error_addr = bursts[0].addr;
          end
          void'(bursts.pop_front());
        end else begin
          beat_index++;
        end
      end
    end
  end

  // Hold the early OKAY low, the decoder waits for the registered response alone
  assign dma.rsp_okay_handshake = 1'b0;

  always_ff @(posedge clk) begin
    dma.rsp_valid <= 1'b0;
    dma.rsp_err   <= 1'b0;
    dma.rsp_resp  <= AXI_RESP_OKAY;
    if (resp_due.size() != 0 && resp_due[0] <= cycle) begin
      dma.rsp_valid <= 1'b1;
      dma.rsp_err   <= resp_code[0] != AXI_RESP_OKAY;
      dma.rsp_resp  <= axi_resp_e'(resp_code[0]);
      void'(resp_due.pop_front());
      void'(resp_code.pop_front());
      outstanding--;
    end
  end

  // Shadow the extrinsic and decision writes
  int sh_i2o[MAX_N];
  bit wr_i2o[MAX_N];
  int sh_o2i[MAX_N];
  bit wr_o2i[MAX_N];
  logic [63:0] sh_dec[S][256];
  bit wr_dec[S][256];

  function automatic int ext_value(input logic [5:0] value);
    return int'($signed(value));
  endfunction

  int merged_writes = 0;
  int merged_in_half = 0;
  int merged_per_half = -1;
  int merged_halves = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.inner_start) merged_in_half = 0;
      for (int b = 0; b < S; b++) begin
        for (int p = 0; p < STEPS; p++) begin
          if (dut.i2o_req[p][b] && dut.i2o_we[p][b]) begin
            for (int lane = 0; lane < 2; lane++) begin
              if (dut.i2o_wmask[p][b][lane*LLR_W]) begin
                int index;
                index = b * w + 2 * int'(dut.i2o_addr[p][b]) + lane;
                if (wr_i2o[index]) fail($sformatf("E_i2o[%0d] written twice in one half", index));
                sh_i2o[index] = ext_value(dut.i2o_wdata[p][b][lane*LLR_W+:LLR_W]);
                wr_i2o[index] = 1'b1;
              end
            end
          end
          if (dut.o2i_req[p][b] && dut.o2i_we[p][b]) begin
            for (int lane = 0; lane < 2; lane++) begin
              if (dut.o2i_wmask[p][b][lane*LLR_W]) begin
                int index;
                index = b * w + 2 * int'(dut.o2i_addr[p][b]) + lane;
                if (wr_o2i[index]) fail($sformatf("E_o2i[%0d] written twice in one half", index));
                sh_o2i[index] = ext_value(dut.o2i_wdata[p][b][lane*LLR_W+:LLR_W]);
                wr_o2i[index] = 1'b1;
              end
            end
          end
        end

        // Count the same-word writes of the two ports, which the array merges
        if (STEPS > 1 && dut.i2o_req[0][b] && dut.i2o_we[0][b] && dut.i2o_req[STEPS-1][b] &&
            dut.i2o_we[STEPS-1][b] && dut.i2o_addr[0][b] == dut.i2o_addr[STEPS-1][b]) begin
          merged_writes++;
          merged_in_half++;
        end
        if (dut.dec_wr_req[b]) begin
          sh_dec[b][dut.dec_wr_addr[b]] = dut.dec_wr_data[b];
          wr_dec[b][dut.dec_wr_addr[b]] = 1'b1;
        end
      end

      // Compare the same-word pairs of a completed inner half with the count given by the test
      if (dut.inner_done && merged_per_half >= 0) begin
        $display("[%0t] %0d merged same-word E_i2o writes in the inner half, expected %0d", $time,
                 merged_in_half, merged_per_half);
        if (merged_in_half != merged_per_half)
          fail($sformatf(
               "%0d merged same-word E_i2o writes in the inner half, expected %0d",
               merged_in_half,
               merged_per_half
               ));
        merged_halves++;
      end
    end
  end

  // Count the clocks in which the merge cover point of the E_i2o array holds
  int merged_cover_clocks = 0;

  if (STEPS > 1) begin : g_merged_cover
    always @(posedge clk) begin
      if (rst_n && dut.u_e_i2o.u_rsc_ext_mem_cov.g_steps.merged != '0) merged_cover_clocks++;
    end
  end

  // Compare each finished half with the model
  int halves_checked = 0;

  task automatic check_array(input string leaf, input int shadow[MAX_N], input bit written[MAX_N]);
    int expected[$];
    int bad;
    read_values(leaf, expected);
    if (expected.size() != n) begin
      fail($sformatf("%s has %0d values, N is %0d", leaf, expected.size(), n));
      return;
    end
    bad = 0;
    for (int i = 0; i < n; i++) begin
      if (!written[i]) begin
        bad++;
        if (bad <= 5) fail($sformatf("%s index %0d never written", leaf, i));
      end else if (shadow[i] != expected[i]) begin
        bad++;
        if (bad <= 5)
          fail($sformatf("%s index %0d is %0d, model %0d", leaf, i, shadow[i], expected[i]));
      end
    end
    halves_checked++;
    $display("[%0t] %s: %0d values, %0d mismatches", $time, leaf, n, bad);
  endtask

  task automatic check_decisions(input int iteration);
    int expected[$];
    int bad;
    string leaf;
    leaf = $sformatf("dec_%0d.txt", iteration);
    read_values(leaf, expected);
    if (expected.size() != k) begin
      fail($sformatf("%s has %0d values, K is %0d", leaf, expected.size(), k));
      return;
    end
    bad = 0;
    for (int b = 0; b < S; b++) begin
      int first;
      int next;
      first = (int'(der.own_step[b]) < k) ? int'(der.own_step[b]) : k;
      next  = (b == S - 1) ? k : ((int'(der.own_step[b+1]) < k) ? int'(der.own_step[b+1]) : k);
      for (int i = first; i < next; i++) begin
        int word;
        int position;
        word = (i - first) / 64;
        position = (i - first) % 64;
        if (!wr_dec[b][word] || sh_dec[b][word][position] !== expected[i][0]) begin
          bad++;
          if (bad <= 5) fail($sformatf("%s bit %0d (bank %0d) differs", leaf, i, b));
        end
      end
    end
    $display("[%0t] %s: %0d decisions, %0d mismatches", $time, leaf, k, bad);
  endtask

  // Flip E_o2i values of one bank around the first inner half of a general code
  localparam int unsigned O2I_FLIP_BANK = (S > 3) ? 3 : S - 1;
  int o2i_used = -1;
  int o2i_unused = -1;
  int o2i_early = -1;
  int o2i_jobs = 0;
  bit o2i_used_flipped = 1'b0;

  task automatic flip_o2i(input int offset, input string what);
    $display("[%0t] flipping E_o2i bank %0d offset %0d (word %0d, value %0d), %s", $time,
             O2I_FLIP_BANK, offset, offset / 2, offset % 2, what);
    dut.u_e_o2i.g_bank[O2I_FLIP_BANK].u_ram.flip_bit(offset / 2, (offset % 2) * LLR_W);
  endtask

  always @(posedge clk) begin
    if (rst_n && job.start) begin
      o2i_jobs++;
      o2i_used_flipped = 1'b0;
    end
    if (rst_n && dut.known_starts && dut.inner_start && o2i_jobs == 2 && o2i_early >= 0) begin
      flip_o2i(o2i_early, "before the window phase writes it");
      o2i_early = -1;
    end
    if (rst_n && dut.known_starts && dut.sched_done) begin
      if (o2i_jobs == 1 && o2i_used >= 0) begin
        flip_o2i(o2i_used, "a value that the pass reads");
        exp_err_mem = MEM_EXT_O2I;
        exp_err_addr = (AXI_ADDR_W'(O2I_FLIP_BANK) << ERR_BANK_LSB) | AXI_ADDR_W'(o2i_used / 2);
        o2i_used = -1;
        o2i_used_flipped = 1'b1;
      end
      if (o2i_jobs == 2 && o2i_unused >= 0) begin
        flip_o2i(o2i_unused, "a value that no job writes");
        o2i_unused = -1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.inner_start) begin
        wr_i2o = '{default: 1'b0};
        wr_o2i = '{default: 1'b0};
      end
      if (dut.outer_start) begin
        wr_o2i = '{default: 1'b0};
        foreach (wr_dec[b]) wr_dec[b] = '{default: 1'b0};
      end
      if (dut.inner_done) begin
        int iteration;
        iteration = int'(dut.u_iter_ctrl.iteration);
        if (iteration < 1) begin
          fail($sformatf("inner half ended in iteration %0d, iterations start at 1", iteration));
        end else if (iteration <= exp_iters && !o2i_used_flipped) begin
          check_array($sformatf("e_i2o_%0d.txt", iteration), sh_i2o, wr_i2o);
        end
      end
      if (dut.pass_start) begin
        int iteration;
        iteration = int'(dut.u_iter_ctrl.pass_iteration);
        if (iteration < 1) begin
          fail($sformatf("packer pass started in iteration %0d, iterations start at 1", iteration));
        end else if (iteration <= exp_iters) begin
          check_array($sformatf("e_o2i_%0d.txt", iteration), sh_o2i, wr_o2i);
          check_decisions(iteration);
        end
      end
    end
  end

  // Flip one stored E_o2i bit of the chosen lane once the inner half of the chosen iteration starts
  always @(posedge clk) begin
    if (rst_n && flip_iteration > 0 && dut.inner_start && dut.u_iter_ctrl.iteration == flip_iteration)
        begin
      $display("[%0t] flipping a bit of E_o2i bank 0 word 0 lane %0d", $time, flip_lane);
      dut.u_e_o2i.g_bank[0].u_ram.flip_bit(0, flip_lane * LLR_W);
      exp_err_mem = MEM_EXT_O2I;
      exp_err_addr = '0;
      flip_iteration = 0;
    end
  end

  // Check the inner-order extrinsics and the boundary states of a general code as the pass starts
  bit boundaries_loaded = 1'b0;

  task automatic check_boundaries();
    int expected[$];
    int bad;
    read_values("boundary.txt", expected);
    if (expected.size() != 3 * S) begin
      fail($sformatf("boundary.txt has %0d values, expected %0d", expected.size(), 3 * S));
      return;
    end
    bad = 0;
    for (int t = 0; t < S; t++) begin
      if (int'(dut.u_correct.end_state[t]) != expected[3*t+1]) begin
        bad++;
        fail($sformatf(
             "lane %0d ends in state %0d, model %0d", t, dut.u_correct.end_state[t], expected[3*t+1]
             ));
      end
      if (int'(dut.u_correct.walk_state[t]) != expected[3*t+2]) begin
        bad++;
        fail($sformatf(
             "lane %0d starts the pass in state %0d, model %0d",
             t,
             dut.u_correct.walk_state[t],
             expected[3*t+2]
             ));
      end
    end
    $display("[%0t] boundary.txt: %0d lanes, %0d mismatches", $time, S, bad);
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.known_starts && dut.sched_done) begin
      check_array("e_first.txt", sh_o2i, wr_o2i);
    end
    if (rst_n && boundaries_loaded) begin
      check_boundaries();
    end
    boundaries_loaded = rst_n && dut.u_correct.pass_go;
  end

  // Count the clocks of the boundary chain and the correction pass
  longint unsigned pass_start_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && dut.known_starts && dut.sched_done) begin
      pass_start_cycle = cycle;
    end
    if (rst_n && dut.known_starts && dut.inner_done) begin
      $display("[%0t] boundary chain and correction pass: %0d cycles", $time,
               cycle - pass_start_cycle);
    end
  end

  // Flip a stored E_o2i bit of the last bank after the first inner half, before the pass reads it
  always @(posedge clk) begin
    if (rst_n && pass_flip && dut.known_starts && dut.sched_done) begin
      $display("[%0t] flipping a bit of E_o2i bank %0d word %0d before the correction pass", $time,
               S - 1, PASS_FLIP_WORD);
      dut.u_e_o2i.g_bank[S-1].u_ram.flip_bit(PASS_FLIP_WORD, 0);
      exp_err_mem = MEM_EXT_O2I;
      exp_err_addr = (AXI_ADDR_W'(S - 1) << ERR_BANK_LSB) | AXI_ADDR_W'(PASS_FLIP_WORD);
      pass_flip = 1'b0;
    end
  end

  // Time the boundary chain and the correction pass. The pass reads STEPS offsets of every lane a clock, the
  // earlier one on port A, and writes each three clocks after its read, so its writes take ceil(W / STEPS) clocks
  // and only the last of them can carry fewer steps.
  bit pass_clocks = 1'b0;
  int pass_halves_timed = 0;
  int pass_write_clocks = 0;
  int pass_steps_written = 0;
  longint unsigned pass_origin = 0;
  longint unsigned pass_first_write = 0;
  longint unsigned pass_last_write = 0;
  longint unsigned pass_short_write = 0;
  longint unsigned window_last_write = 0;

  function automatic int pass_clock_count();
    return (w + int'(STEPS) - 1) / int'(STEPS);
  endfunction

  always @(posedge clk) begin
    if (rst_n && pass_clocks && dut.known_starts) begin
      if (dut.ord_req != '0) window_last_write = cycle;
      if (dut.sched_done) begin
        pass_origin = cycle;
        pass_write_clocks = 0;
        pass_steps_written = 0;
        pass_short_write = 0;
        if (window_last_write + 1 != cycle) begin
          fail($sformatf(
               "window phase ends %0d clocks before the chain starts", cycle - window_last_write));
        end
      end
      if (dut.pass_i2o_req != '0) begin
        int steps;
        steps = 0;
        for (int p = 0; p < STEPS; p++) begin
          if (dut.pass_i2o_req[p] == '1 && steps == p) begin
            steps++;
          end else if (dut.pass_i2o_req[p] != '0) begin
            fail($sformatf("pass writes banks %b of step %0d in one clock", dut.pass_i2o_req[p], p
                 ));
          end
        end
        if (steps < STEPS) pass_short_write = cycle;
        if (pass_write_clocks == 0) pass_first_write = cycle;
        pass_last_write = cycle;
        pass_write_clocks++;
        pass_steps_written += steps;
      end
      if (dut.inner_done) begin
        $display(
            "[%0t] pass writes %0d steps in clocks %0d to %0d (%0d clocks), half ends in clock %0d",
            $time, pass_steps_written, pass_first_write - pass_origin,
            pass_last_write - pass_origin, pass_write_clocks, cycle - pass_origin);
        if (pass_steps_written != w)
          fail($sformatf("pass wrote %0d steps of every lane, W is %0d", pass_steps_written, w));
        if (pass_write_clocks != pass_clock_count())
          fail($sformatf(
               "pass wrote in %0d clocks, expected %0d", pass_write_clocks, pass_clock_count()));
        if (pass_short_write != 0 && (pass_short_write != pass_last_write || w % int'(STEPS) == 0))
          fail(
              $sformatf(
              "pass writes fewer than %0d steps in clock %0d", STEPS, pass_short_write - pass_origin
              ));
        if (pass_first_write - pass_origin != 64'd4)
          fail($sformatf(
               "first pass write %0d clocks after the window phase, expected 4",
               pass_first_write - pass_origin
               ));
        if (pass_last_write - pass_origin != longint'(pass_clock_count() + 3))
          fail($sformatf(
               "last pass write %0d clocks after the window phase, expected %0d",
               pass_last_write - pass_origin,
               pass_clock_count() + 3
               ));
        if (cycle - pass_origin != longint'(pass_clock_count() + 4))
          fail($sformatf(
               "half ends %0d clocks after the window phase, expected %0d",
               cycle - pass_origin,
               pass_clock_count() + 4
               ));
        pass_halves_timed++;
      end
    end
  end

  // Flip a decision bit of the last bank once its outer half has written it, or of the other
  // buffer, which the pass reads to compare
  always @(posedge clk) begin
    if (rst_n && dec_flip_iteration > 0 && dut.pass_start &&
        int'(dut.u_iter_ctrl.pass_iteration) == dec_flip_iteration) begin
      int buffer;
      buffer = (dec_flip_iteration + int'(dec_flip_other)) % 2;
      $display("[%0t] flipping a bit of decision buffer %0d bank %0d word %0d", $time, buffer,
               S - 1, DEC_FLIP_WORD);
      if (buffer == 0) begin
        dut.u_dec_mem.g_buffer[0].g_bank[S-1].u_ram.flip_bit(DEC_FLIP_WORD, 0);
      end else begin
        dut.u_dec_mem.g_buffer[1].g_bank[S-1].u_ram.flip_bit(DEC_FLIP_WORD, 0);
      end
      exp_err_mem = MEM_DECISION;
      exp_err_addr = (AXI_ADDR_W'(buffer) << ERR_BUFFER_LSB) |
          (AXI_ADDR_W'(S - 1) << ERR_BANK_LSB) | AXI_ADDR_W'(DEC_FLIP_WORD);
      dec_flip_iteration = 0;
    end
  end

  // Flip the upper value of two E_i2o pairs in a row of bank 0 when the outer half of the chosen
  // iteration starts. The reader takes both as whole pairs, and the first one must be named. With
  // +i2o_flip_one only the second pair is flipped, which two steps a clock read on port B.
  bit i2o_flip_one = 1'b0;

  always @(posedge clk) begin
    if (rst_n && i2o_flip_iteration > 0 && dut.outer_start &&
        int'(dut.u_iter_ctrl.iteration) == i2o_flip_iteration) begin
      if (i2o_flip_one) begin
        $display("[%0t] flipping the upper value of E_i2o bank 0 word %0d", $time,
                 I2O_FLIP_WORD + 1);
      end else begin
        $display("[%0t] flipping the upper values of E_i2o bank 0 words %0d and %0d", $time,
                 I2O_FLIP_WORD, I2O_FLIP_WORD + 1);
        dut.u_e_i2o.g_bank[0].u_ram.flip_bit(I2O_FLIP_WORD, LLR_W);

        // Let the macro take the first flip before the second, as both pass through one event
        #1;
      end
      dut.u_e_i2o.g_bank[0].u_ram.flip_bit(I2O_FLIP_WORD + 1, LLR_W);
      exp_err_mem = MEM_EXT_I2O;
      exp_err_addr = AXI_ADDR_W'(i2o_flip_one ? I2O_FLIP_WORD + 1 : I2O_FLIP_WORD);
      i2o_flip_iteration = 0;
    end
  end

  // Watchdog sized from the job, generous so that only a hang trips it
  longint unsigned start_cycle = 0;
  longint unsigned watchdog_cycles = longint'(WATCHDOG_SLACK);

  always @(posedge clk) begin
    if (cycle - start_cycle > watchdog_cycles) begin
      $display("FAIL: watchdog after %0d cycles of the job, limit %0d", cycle - start_cycle,
               watchdog_cycles);
      $fatal(1, "watchdog");
    end
  end

  // Print the clock of every half start and end with +trace_halves
  bit trace_halves = 1'b0;

  always @(posedge clk) begin
    if (rst_n && trace_halves) begin
      if (dut.inner_start)
        $display("[%0t] clock %0d: inner half starts", $time, cycle - start_cycle);
      if (dut.known_starts && dut.sched_done) begin
        $display("[%0t] clock %0d: window phase ends", $time, cycle - start_cycle);
      end
      if (dut.inner_done) $display("[%0t] clock %0d: inner half ends", $time, cycle - start_cycle);
      if (dut.outer_start)
        $display("[%0t] clock %0d: outer half starts", $time, cycle - start_cycle);
      if (dut.pass_start) $display("[%0t] clock %0d: outer half ends", $time, cycle - start_cycle);
      if (job.done) $display("[%0t] clock %0d: job done", $time, cycle - start_cycle);
    end
  end

  // Run one job
  initial begin
    int words[$];
    int fd;
    logic [63:0] item;
    logic [63:0] expected_words[$];
    int status_expected;
    longint unsigned out_addr;

    if (!$value$plusargs("out=%s", dir)) begin
      $display("FAIL: no +out= folder");
      $finish;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("flip_iter=%d", flip_iteration));
    void'($value$plusargs("flip_lane=%d", flip_lane));
    void'($value$plusargs("bus_error_beat=%d", bus_error_beat));
    void'($value$plusargs("abort_cycle=%d", abort_cycle));
    void'($value$plusargs("abort_iter=%d", abort_iteration));
    void'($value$plusargs("abort_outer_iter=%d", abort_outer_iteration));
    void'($value$plusargs("abort_delay=%d", abort_delay));
    void'($value$plusargs("dec_flip_iter=%d", dec_flip_iteration));
    dec_flip_other = $test$plusargs("dec_flip_other");
    void'($value$plusargs("i2o_flip_iter=%d", i2o_flip_iteration));
    i2o_flip_one = $test$plusargs("i2o_flip_one");
    void'($value$plusargs("expect_iters=%d", expect_iters));
    void'($value$plusargs("data_ready_period=%d", data_ready_period));
    kill_parity = $test$plusargs("kill_parity");
    void'($value$plusargs("pass_abort=%d", pass_abort_delay));
    pass_flip = $test$plusargs("pass_flip");
    if ($test$plusargs("pass_clocks")) pass_clocks = 1'b1;
    if ($test$plusargs("trace_halves")) trace_halves = 1'b1;
    void'($value$plusargs("o2i_used=%d", o2i_used));
    void'($value$plusargs("o2i_unused=%d", o2i_unused));
    void'($value$plusargs("o2i_early=%d", o2i_early));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("merged_per_half=%d", merged_per_half));
    void'($urandom(seed));

    // Make the model vectors of this case
    if ($value$plusargs("gen=%s", gen_args)) begin
      string command;
      command = $sformatf(
          "python3 dv/dp/dp_vectors.py --build %s --seed %0d --out %s",
          (S == S_LARGE) ? "large" : "small",
          seed,
          dir
      );
      foreach (gen_args[i]) begin
        if (gen_args[i] == ",") gen_args[i] = " ";
      end
      command = {command, " ", gen_args, " > ", dir, "/gen.log 2>&1"};
      $display("[%0t] %s", $time, command);
      if ($system(command) != 0) begin
        $display("FAIL: vector generation failed");
        $finish;
      end
    end

    read_config();
    read_values("chan.txt", words);
    if (words.size() != n) begin
      $display("FAIL: chan.txt has %0d values, N is %0d", words.size(), n);
      $finish;
    end
    foreach (words[i]) chan[i] = llr_t'(words[i]);
    $display("[%0t] K %0d N %0d W %0d S %0d, max_iter %0d, stop mask %0d", $time, k, n, w, S,
             max_iter, stop_mask);

    // Allow a multiple of the expected cycles, two halves of W steps per iteration and the pass
    watchdog_cycles = longint'(WATCHDOG_FACTOR * (int'(max_iter) * (2 * w + WATCHDOG_HALF) + k) +
                               WATCHDOG_SLACK);
    $display("[%0t] watchdog at %0d cycles a job", $time, watchdog_cycles);

    // Configure the job
    out_addr = 64'h1000 - 64'h40;
    job.start = 1'b0;
    job.stop = 1'b0;
    job.slot = '0;
    job.slot_cfg = cfg;
    job.slot_der = der;
    job.crc_cols = crc_cols;
    job.trellis_outer = outer_trellis;
    job.trellis_inner = inner_trellis;
    job.max_iter = max_iter;
    job.stop_mask = stop_mask;
    job.out_addr = out_addr;
    job.in_addr = '0;
    job.frame = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Run the job, again on the same frame when asked, so the second job must not see the first
    for (int run = 0; run < jobs; run++) begin
      memory.delete();
      expected_words = {};
      start_cycle = cycle;
      job.start <= 1'b1;
      @(posedge clk);
      job.start <= 1'b0;
      fork
        begin
          if (abort_cycle >= 0 && run == 0) begin
            repeat (abort_cycle) @(posedge clk);
            $display("[%0t] abort request", $time);
            job.stop <= 1'b1;
          end

          // Abort early in the inner half of the chosen iteration, while the previous pass still
          // drains, because a parity error that arrives after the drain is never recorded
          if (abort_iteration > 0 && run == 0) begin
            do begin
              @(posedge clk);
            end while (!(dut.inner_start && int'(dut.u_iter_ctrl.iteration) == abort_iteration));
            repeat (abort_delay) @(posedge clk);
            $display("[%0t] abort request in the inner half of iteration %0d", $time,
                     abort_iteration);
            job.stop <= 1'b1;
          end

          // Abort in the outer half of the chosen iteration, once each lane has taken about half of the steps it
          // owns, so the abort falls inside the half at any STEPS
          if (abort_outer_iteration > 0 && run == 0) begin
            do begin
              @(posedge clk);
            end while (
                !(dut.outer_start && int'(dut.u_iter_ctrl.iteration) == abort_outer_iteration));
            repeat ((k + 4) / (2 * S * STEPS)) @(posedge clk);
            $display("[%0t] abort request %0d clocks into the outer half of iteration %0d", $time,
                     (k + 4) / (2 * S * STEPS), abort_outer_iteration);
            job.stop <= 1'b1;
          end

          // Abort while the correction pass runs
          if (pass_abort_delay >= 0 && run == 0) begin
            do begin
              @(posedge clk);
            end while (!dut.u_correct.pass_go);
            repeat (pass_abort_delay) @(posedge clk);
            $display("[%0t] abort request in the correction pass", $time);
            job.stop <= 1'b1;
          end
        end
      join_none
      while (!job.done) @(posedge clk);
      job.stop <= 1'b0;
      $display("[%0t] done after %0d cycles: status %0d iterations %0d corrected %0d", $time,
               cycle - start_cycle, job.done_status, job.done_iters, job.done_corrected);

      // Compare the outcome
      status_expected = exp_status;
      if (run == 0 && $test$plusargs("expect_parity")) status_expected = ST_PARITY;
      if (run == 0 && $test$plusargs("expect_bus_err")) status_expected = ST_BUS_ERR;
      if (run == 0 && $test$plusargs("expect_aborted")) status_expected = ST_ABORTED;
      if (int'(job.done_status) != status_expected) begin
        fail($sformatf("status %0d, expected %0d", job.done_status, status_expected));
      end

      // A job that stops early reports the outer halves completed before the stop
      if (run == 0 && status_expected != exp_status && expect_iters >= 0) begin
        if (int'(job.done_iters) != expect_iters) begin
          fail($sformatf(
               "iterations %0d after the early stop, expected %0d", job.done_iters, expect_iters));
        end
      end
      if (status_expected == exp_status) begin
        if (int'(job.done_iters) != exp_iters) begin
          fail($sformatf("iterations %0d, model %0d", job.done_iters, exp_iters));
        end
        if (int'(job.done_corrected) != exp_corrected) begin
          fail($sformatf("corrected bits %0d, model %0d", job.done_corrected, exp_corrected));
        end
        fd = $fopen(file_name("out_words.txt"), "r");
        while ($fscanf(fd, "%h", item) == 1) expected_words.push_back(item);
        $fclose(fd);
        foreach (expected_words[i]) begin
          longint unsigned address;
          address = (out_addr >> 3) + longint'(i);
          if (!memory.exists(address)) begin
            fail($sformatf("output word %0d not written", i));
          end else if (memory[address] !== expected_words[i]) begin
            fail($sformatf("output word %0d is %h, model %h", i, memory[address], expected_words[i]
                 ));
          end
        end
        if (memory.exists((out_addr >> 3) + longint'(expected_words.size()))) begin
          fail("a word past the output was written");
        end
        $display("[%0t] %0d output words compared", $time, expected_words.size());
      end else if (status_expected == ST_PARITY) begin
        if (job.done_err_mem != exp_err_mem) begin
          fail($sformatf(
               "parity error names memory %0d, expected %0d", job.done_err_mem, exp_err_mem));
        end
        if (job.done_err_addr != exp_err_addr) begin
          fail($sformatf("parity error address %h, expected %h", job.done_err_addr, exp_err_addr));
        end
        $display("[%0t] parity error in memory %0d at %h", $time, job.done_err_mem,
                 job.done_err_addr);
      end else if (status_expected == ST_BUS_ERR) begin
        // Compare the bus error with the burst that got SLVERR
        if (job.done_err_addr != AXI_ADDR_W'(bus_error_addr)) begin
          fail($sformatf("bus error address %h, expected %h", job.done_err_addr, bus_error_addr));
        end
        if (job.done_err_resp != AXI_RESP_SLVERR) begin
          fail($sformatf("bus error response %0d, expected SLVERR", job.done_err_resp));
        end
        $display("[%0t] bus error response %0d at %h", $time, job.done_err_resp, job.done_err_addr);
      end
      if (outstanding != 0) fail("writes outstanding at done");
    end

    repeat (50) @(posedge clk);

    // Make sure the injected faults took effect
    if (kill_parity) begin
      $display("[%0t] %0d frame reads failed while killed", $time, kill_parity_count);
      if (kill_parity_count == 0) fail("no frame read was issued while the feed was killed");
    end
    if (dec_flip_iteration > 0) fail("the decision bit was never flipped");
    if (i2o_flip_iteration > 0) fail("the E_i2o values were never flipped");
    if (pass_flip) fail("the E_o2i bit was never flipped before a correction pass");
    if (pass_clocks && pass_halves_timed == 0) fail("no correction pass was timed");
    if (merged_per_half >= 0 && merged_halves == 0)
      fail("no inner half was checked for merged writes");
    if ((merged_writes != 0) != (merged_cover_clocks != 0))
      fail($sformatf(
           "%0d merged writes counted, but the E_i2o merge cover point held in %0d clocks",
           merged_writes,
           merged_cover_clocks
           ));
    if (o2i_used >= 0 || o2i_unused >= 0 || o2i_early >= 0)
      fail("an E_o2i value was never flipped");

    if (STEPS > 1) begin
      $display(
          "[%0t] %0d merged same-word E_i2o writes, merge cover point of E_i2o held in %0d clocks",
          $time, merged_writes, merged_cover_clocks);
    end

    if (errors == 0) begin
      $display("PASS: %0d halves checked", halves_checked);
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
