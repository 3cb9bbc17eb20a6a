// Outer half feed and result testbench

module rsc_outer_tb;
  import rsc_pkg::*;

  parameter int unsigned S = 8;
  parameter int unsigned STEPS = 1;

  localparam int unsigned WORD_W = EXT_OFF_W - 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned VALUES = 2 * STEPS;
  localparam int unsigned VALUE_W = $clog2(VALUES + 1);
  localparam int unsigned REACH = 2 * TB_DEPTH;
  localparam int unsigned MAX_N = N_MAX;
  localparam int unsigned DEC_DEPTH = (N_MAX / S + DEC_WORD_W - 1) / DEC_WORD_W;
  localparam int unsigned DEC_ADDR_W = (DEC_DEPTH > 1) ? $clog2(DEC_DEPTH) : 1;
  localparam int unsigned ENGINE_DELAY = 40;
  localparam int unsigned TIMEOUT = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Case
  int unsigned seed = 1;
  int k = 64;
  int period = 1;
  logic [2*PUNCT_P_MAX-1:0] mask = 16'h0003;
  int n;
  int w;
  int errors = 0;
  int values[MAX_N];
  int step_of[MAX_N];
  int bit_of[MAX_N];
  int first_kept[K_MAX+TAIL_STEPS];
  int need_of[K_MAX+TAIL_STEPS];

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("FAIL: %s", text);
  endtask

  // Kept bits of every step from the puncture pattern
  task automatic build_frame();
    n = 0;
    for (int s = 0; s < k + TAIL_STEPS; s++) begin
      int phase;
      phase = s % period;
      first_kept[s] = n;
      need_of[s] = 0;
      for (int b = 0; b < 2; b++) begin
        if (mask[2*phase+b]) begin
          step_of[n] = s;
          bit_of[n]  = b;
          n++;
          need_of[s]++;
        end
      end
    end
    w = n / S;
    if (w * S != n) begin
      $display("FAIL: S = %0d does not divide N = %0d", S, n);
      $finish;
    end
    for (int i = 0; i < n; i++) values[i] = $urandom_range(63) - 32;
  endtask

  // Half control
  logic start;
  logic kill;
  logic [HALF_ID_W-1:0] half_id;
  logic signed [SHIFT_W-1:0] start_shift;
  logic [W_W-1:0] start_offset;
  logic [STEP_W-1:0] rd_step[S];
  logic [3:0] rd_phase[S];

  // Reader
  logic [S-1:0] lane_ready;
  logic [STEPS-1:0][S-1:0] i2o_req;
  logic [STEPS-1:0][WORD_W-1:0] i2o_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_rdata;
  logic [STEPS-1:0][S-1:0][1:0] i2o_parity_err;
  logic [S-1:0][VALUE_W-1:0] reserve;
  logic [S-1:0][VALUE_W-1:0] push_count;
  llr_t [S-1:0][VALUES-1:0] push_value;
  logic push_owned;
  logic [VALUES-1:0] push_final;
  logic read_failed;
  logic data_done;
  logic parity_err;
  mem_id_e parity_mem;
  logic [AXI_ADDR_W-1:0] parity_addr;

  rsc_outer_reader #(
      .S    (S),
      .STEPS(STEPS)
  ) u_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .kill          (kill),
      .w             (W_W'(w)),
      .start_shift   (start_shift),
      .start_offset  (start_offset),
      .lane_ready    (lane_ready),
      .i2o_req       (i2o_req),
      .i2o_addr      (i2o_addr),
      .i2o_rdata     (i2o_rdata),
      .i2o_parity_err(i2o_parity_err),
      .reserve       (reserve),
      .push_count    (push_count),
      .push_value    (push_value),
      .push_owned    (push_owned),
      .push_final    (push_final),
      .read_failed   (read_failed),
      .data_done     (data_done),
      .parity_err    (parity_err),
      .parity_mem    (parity_mem),
      .parity_addr   (parity_addr)
  );

  // E_i2o with two clocks of read latency, one access per bank and port
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] read_word;

  function automatic logic [EXT_PAIR_W-1:0] stored_word(input int bank, input int word);
    logic [EXT_PAIR_W-1:0] pair;
    pair = '0;
    for (int h = 0; h < 2; h++) begin
      if (2 * word + h < w) pair[h*LLR_W+:LLR_W] = LLR_W'(values[bank*w+2*word+h]);
    end
    return pair;
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        if (i2o_req[p][b]) read_word[p][b] <= stored_word(b, int'(i2o_addr[p]));
      end
    end
    i2o_rdata <= read_word;
  end

  assign i2o_parity_err = '0;

  // Lanes
  logic [S-1:0] lane_done;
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
  llr_t [S-1:0][STEPS-1:0] res_ext_a;
  llr_t [S-1:0][STEPS-1:0] res_ext_b;
  logic [S-1:0][STEPS-1:0] res_hard_m;
  logic [S-1:0][STEPS-1:0] o2i_req;
  logic [S-1:0][STEPS-1:0][WORD_W-1:0] o2i_addr;
  logic [S-1:0][STEPS-1:0][EXT_PAIR_W-1:0] o2i_wdata;
  logic [S-1:0][STEPS-1:0][EXT_PAIR_W-1:0] o2i_wmask;
  logic [S-1:0] dec_req;
  logic [S-1:0][DEC_ADDR_W-1:0] dec_addr;
  logic [S-1:0][DEC_WORD_W-1:0] dec_wdata;

  for (genvar t = 0; t < S; t++) begin : g_lane
    rsc_outer_gearbox #(
        .STEPS(STEPS)
    ) u_gearbox (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (start),
        .kill        (kill),
        .half_id     (half_id),
        .k           (K_W'(k)),
        .punct_period(4'(period)),
        .punct_mask  (mask),
        .rd_step     (rd_step[t]),
        .rd_phase    (rd_phase[t]),
        .ready       (lane_ready[t]),
        .reserve     (reserve[t]),
        .push_count  (push_count[t]),
        .push_value  (push_value[t]),
        .push_owned  (push_owned),
        .push_final  (push_final),
        .read_failed (read_failed),
        .data_done   (data_done),
        .step_valid  (step_valid[t]),
        .step_first  (step_first[t]),
        .step_known  (step_known[t]),
        .step_last   (step_last[t]),
        .step_end    (step_end[t]),
        .step_flush  (step_flush[t]),
        .step_a      (step_a[t]),
        .step_b      (step_b[t]),
        .step_tag    (step_tag[t])
    );

    rsc_out_gearbox #(
        .STEPS    (STEPS),
        .DEC_DEPTH(DEC_DEPTH)
    ) u_out_gearbox (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (start),
        .kill      (kill),
        .half_id   (half_id),
        .done      (lane_done[t]),
        .res_valid (res_valid[t]),
        .res_tag   (res_tag[t]),
        .res_ext_a (res_ext_a[t]),
        .res_ext_b (res_ext_b[t]),
        .res_hard_m(res_hard_m[t]),
        .o2i_req   (o2i_req[t]),
        .o2i_addr  (o2i_addr[t]),
        .o2i_wdata (o2i_wdata[t]),
        .o2i_wmask (o2i_wmask[t]),
        .dec_req   (dec_req[t]),
        .dec_addr  (dec_addr[t]),
        .dec_wdata (dec_wdata[t])
    );
  end

  // Expected step of a lane, written from the puncture pattern
  typedef struct packed {
    int step;
    int llr_a;
    int llr_b;
    bit own_a;
    bit own_b;
    bit info;
    bit final_step;
    bit first;
    bit known;
    bit last;
    bit stream_end;
  } step_t;

  step_t expected[S][$];
  int hard_expected[S][$];

  function automatic bit owned(input int t, input int index);
    return index >= t * w && index < (t + 1) * w;
  endfunction

  task automatic expect_lane(input int t);
    int first_index;
    int last_index;
    int s;
    first_index = (t * w - int'(REACH) > 0) ? t * w - int'(REACH) : 0;
    last_index = ((t + 1) * w - 1 + int'(REACH) < n) ? (t + 1) * w - 1 + int'(REACH) : n - 1;
    rd_step[t] = STEP_W'(step_of[first_index]);
    rd_phase[t] = 4'(2 * (step_of[first_index] % period) + bit_of[first_index]);
    s = step_of[first_index];
    if (first_index != first_kept[s]) s++;
    expected[t] = {};
    hard_expected[t] = {};
    while (s < k + TAIL_STEPS && first_kept[s] + need_of[s] - 1 <= last_index) begin
      step_t item;
      int a;
      int phase;
      a = first_kept[s];
      phase = s % period;
      item.step = s;
      item.llr_a = mask[2*phase] ? values[a] : 0;
      item.llr_b = mask[2*phase+1] ? values[a+need_of[s]-1] : 0;
      item.own_a = mask[2*phase] && owned(t, a);
      item.own_b = mask[2*phase+1] && owned(t, a + need_of[s] - 1);
      item.info = owned(t, a) && s < k;
      item.final_step = a == (t + 1) * w - 1 || (need_of[s] == 2 && a + 1 == (t + 1) * w - 1);
      item.first = expected[t].size() == 0;
      item.known = item.first && s == 0;
      item.last = s == k + TAIL_STEPS - 1;
      item.stream_end = 1'b0;
      expected[t].push_back(item);
      if (item.info) hard_expected[t].push_back(item.llr_a & 1);
      s++;
    end
    expected[t][$].stream_end = 1'b1;
  endtask

  // Compare each lane's steps in order and keep them for the result side
  int seen[S];
  step_t engine_queue[S][$];
  int flush_clocks[S];
  int last_step_cycle;
  int cycle = 0;
  int steps_in_clock[STEPS+1];

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int t = 0; t < S; t++) begin
        int taken;
        taken = 0;
        if (step_flush[t]) flush_clocks[t]++;
        for (int i = 0; i < STEPS; i++) begin
          if (step_valid[t][i]) begin
            step_t got;
            outer_tag_t tag;
            tag = step_tag[t][i];
            taken++;
            if (i > 0 && !step_valid[t][i-1]) fail($sformatf("lane %0d: step 1 without step 0", t));
            got.step = -1;
            got.llr_a = int'(step_a[t][i]);
            got.llr_b = int'(step_b[t][i]);
            got.own_a = tag.own_a;
            got.own_b = tag.own_b;
            got.info = tag.info;
            got.final_step = tag.final_step;
            got.first = step_first[t][i];
            got.known = step_known[t][i];
            got.last = step_last[t][i];
            got.stream_end = step_end[t][i];
            if (tag.half_id != half_id) fail($sformatf("lane %0d: half ID %0d", t, tag.half_id));
            if (seen[t] >= expected[t].size()) begin
              fail($sformatf("lane %0d: step past the %0d expected", t, expected[t].size()));
            end else begin
              step_t want;
              want = expected[t][seen[t]];
              got.step = want.step;
              if (got != want) begin
                fail($sformatf(
                     "lane %0d step %0d: a %0d b %0d own %b%b info %b final %b first %b known %b last %b end %b, expected a %0d b %0d own %b%b info %b final %b first %b known %b last %b end %b",
                     t,
                     want.step,
                     got.llr_a,
                     got.llr_b,
                     got.own_a,
                     got.own_b,
                     got.info,
                     got.final_step,
                     got.first,
                     got.known,
                     got.last,
                     got.stream_end,
                     want.llr_a,
                     want.llr_b,
                     want.own_a,
                     want.own_b,
                     want.info,
                     want.final_step,
                     want.first,
                     want.known,
                     want.last,
                     want.stream_end
                     ));
              end
              engine_queue[t].push_back(want);
              last_step_cycle = cycle;
            end
            seen[t]++;
          end
        end
        steps_in_clock[taken]++;
      end
    end
  end

  // Engine stand-in: results equal to the priors after a fixed delay, handed out in random groups
  int ready_at[S][$];

  always @(posedge clk) begin
    for (int t = 0; t < S; t++) begin
      res_valid[t] <= '0;
      while (ready_at[t].size() < engine_queue[t].size())
      ready_at[t].push_back(cycle + ENGINE_DELAY);
      if (rst_n) begin
        int count;
        count = $urandom_range(STEPS);
        if ($urandom_range(3) == 0) count = 0;
        for (int i = 0; i < STEPS; i++) begin
          if (i < count && engine_queue[t].size() != 0 && ready_at[t][0] <= cycle) begin
            step_t item;
            outer_tag_t tag;
            item = engine_queue[t].pop_front();
            void'(ready_at[t].pop_front());
            tag = '0;
            tag.half_id = half_id;
            tag.own_a = item.own_a;
            tag.own_b = item.own_b;
            tag.info = item.info;
            tag.final_step = item.final_step;
            res_valid[t][i] <= 1'b1;
            res_tag[t][i] <= tag;
            res_ext_a[t][i] <= llr_t'(item.llr_a);
            res_ext_b[t][i] <= llr_t'(item.llr_b);
            res_hard_m[t][i] <= item.llr_a[0];
          end
        end
      end
    end
  end

  // Shadow the lane banks
  int o2i[MAX_N];
  bit o2i_written[MAX_N];
  logic [DEC_WORD_W-1:0] dec[S][DEC_DEPTH];
  bit dec_written[S][DEC_DEPTH];
  int outer_merged = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < S; t++) begin
        for (int p = 0; p < STEPS; p++) begin
          if (o2i_req[t][p]) begin
            for (int h = 0; h < 2; h++) begin
              if (o2i_wmask[t][p][h*LLR_W]) begin
                int index;
                index = t * w + 2 * int'(o2i_addr[t][p]) + h;
                if (index >= (t + 1) * w) begin
                  fail($sformatf("lane %0d writes offset %0d past its bank", t, index - t * w));
                end else begin
                  if (o2i_written[index]) fail($sformatf("E_o2i[%0d] written twice", index));
                  o2i[index] = int'($signed(o2i_wdata[t][p][h*LLR_W+:LLR_W]));
                  o2i_written[index] = 1'b1;
                end
              end
            end
          end
        end
        if (STEPS > 1 && o2i_req[t][0] && o2i_req[t][STEPS-1] &&
            o2i_addr[t][0] == o2i_addr[t][STEPS-1]) begin
          outer_merged++;
        end
        if (dec_req[t]) begin
          if (dec_written[t][dec_addr[t]])
            fail($sformatf("lane %0d decision word written twice", t));
          dec[t][dec_addr[t]] = dec_wdata[t];
          dec_written[t][dec_addr[t]] = 1'b1;
        end
      end
    end
  end

  initial begin
    int start_cycle;
    int limit;
    logic [S-1:0] done_seen;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("k=%d", k));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("mask=%h", mask));
    void'($urandom(seed));
    build_frame();
    for (int t = 0; t < S; t++) expect_lane(t);
    start_shift = -SHIFT_W'((int'(REACH) + w - 1) / w);
    start_offset = W_W'(((int'(REACH) + w - 1) / w) * w - int'(REACH));
    half_id = HALF_ID_W'(1);
    $display("[%0t] S %0d STEPS %0d K %0d period %0d mask %h: N %0d W %0d, lane 1 has %0d steps",
             $time, S, STEPS, k, period, mask, n, w, expected[S>1?1 : 0].size());

    start = 1'b0;
    kill  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    start <= 1'b1;
    start_cycle = cycle;
    @(posedge clk);
    start <= 1'b0;

    // Wait for every lane to end its half
    done_seen = '0;
    limit = 0;
    while (done_seen != '1 && limit < TIMEOUT) begin
      @(posedge clk);
      done_seen |= lane_done;
      limit++;
    end
    if (done_seen != '1) fail($sformatf("lanes %b never ended the half", ~done_seen));
    repeat (4) @(posedge clk);

    // Check the step counts, the flush and the lane banks
    for (int t = 0; t < S; t++) begin
      int first_bad;
      if (seen[t] != expected[t].size()) begin
        fail($sformatf("lane %0d took %0d steps, expected %0d", t, seen[t], expected[t].size()));
      end
      if (expected[t][$].last ? flush_clocks[t] * int'(STEPS) < int'(TB_DEPTH) - 1 :
          flush_clocks[t] != 0) begin
        fail($sformatf("lane %0d flushed for %0d clocks", t, flush_clocks[t]));
      end
      first_bad = -1;
      for (int i = t * w; i < (t + 1) * w; i++) begin
        if (!o2i_written[i] || o2i[i] != values[i]) begin
          if (first_bad < 0) begin
            fail(
                $sformatf(
                "E_o2i[%0d] is %0d (written %b), expected %0d", i, o2i[i], o2i_written[i], values[i]
                ));
          end
          first_bad = i;
        end
      end
      for (int i = 0; i < hard_expected[t].size(); i++) begin
        if (!dec_written[t][i/DEC_WORD_W] ||
            dec[t][i/DEC_WORD_W][i%DEC_WORD_W] !== 1'(hard_expected[t][i])) begin
          fail($sformatf("lane %0d decision %0d differs", t, i));
          break;
        end
      end
      if (hard_expected[t].size() % DEC_WORD_W != 0 && dec_written[t][hard_expected[t].size()/DEC_WORD_W]) begin
        if (dec[t][hard_expected[t].size()/DEC_WORD_W] >> (hard_expected[t].size() % DEC_WORD_W) != 0)
          fail($sformatf("lane %0d last decision word has bits past the end", t));
      end
    end
    $display("[%0t] last step %0d clocks after the start, %0d values a lane at most", $time,
             last_step_cycle - start_cycle, w + 2 * int'(REACH));
    for (int i = 1; i <= STEPS; i++) begin
      $display("[%0t] lane clocks with %0d steps: %0d", $time, i, steps_in_clock[i]);
    end
    if (STEPS > 1) $display("[%0t] %0d same-word outer writes", $time, outer_merged);
    if (errors == 0) begin
      $display("PASS: %0d lanes, %0d values", S, n);
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
