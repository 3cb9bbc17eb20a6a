// Metric manager testbench

module rsc_metric_tb
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_LARGE,
    parameter int unsigned STEPS = 1
);

  localparam int unsigned WATCHDOG_CLOCKS = 20_000_000;
  localparam int unsigned RESET_CLOCKS = 3;
  localparam int unsigned DRAIN_CLOCKS = 12;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned FLUSH_STEPS = TB_DEPTH - 1;
  localparam int unsigned WINDOW_STEPS_MAX = 70;
  localparam int unsigned PROFILES = 5;

  // One step of the stream and what the reference expects of it
  typedef struct {
    bit first;
    bit known;
    bit last;
    int a;
    int b;
  } step_t;

  typedef struct {
    bit flush;
    bit first;
    bit [M_MAX-1:0] win;
    int delta[M_MAX];
    int step;
  } result_t;

  typedef struct {
    int metric[M_MAX];
    int states;
    int step;
  } metrics_t;

  typedef struct {
    int state;
    int step;
  } read_t;

  logic clk;
  logic rst_n;

  siso_mode_e mode;
  logic [NU_W-1:0] nu;
  logic [M_MAX-1:0] tie_pred1;
  logic [M_MAX-1:0][1:0] lab_m;
  logic [M_MAX-1:0][1:0][1:0] lab_c;

  logic [STEPS-1:0] step_valid;
  logic [STEPS-1:0] step_first;
  logic [STEPS-1:0] step_known_start;
  logic [STEPS-1:0] step_last;
  logic step_flush;
  llr_t [STEPS-1:0] step_llr_a;
  llr_t [STEPS-1:0] step_llr_b;

  logic [STEPS-1:0] xchg_step;
  logic [STEPS-1:0] xchg_flush;
  logic [STEPS-1:0] xchg_first;
  logic [STEPS-1:0][M_MAX-1:0] xchg_win;
  rel_t [STEPS-1:0][M_MAX-1:0] xchg_delta;
  logic [STEPS-1:0] read_valid;
  state_t [STEPS-1:0] read_state;

  rsc_metric_manager #(
      .STEPS(STEPS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .siso_mode       (mode),
      .siso_nu         (nu),
      .siso_tie_pred1  (tie_pred1),
      .siso_lab_m      (lab_m),
      .siso_lab_c      (lab_c),
      .siso_valid      (step_valid),
      .siso_first      (step_first),
      .siso_known_start(step_known_start),
      .siso_last       (step_last),
      .siso_flush      (step_flush),
      .siso_llr_a      (step_llr_a),
      .siso_llr_b      (step_llr_b),
      .xchg_step       (xchg_step),
      .xchg_flush      (xchg_flush),
      .xchg_first      (xchg_first),
      .xchg_win        (xchg_win),
      .xchg_delta      (xchg_delta),
      .read_valid      (read_valid),
      .read_state      (read_state)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned clocks = 0;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("FAIL: watchdog expired after %0d clocks", clocks);
      $fatal(1, "watchdog");
    end
  end

  // Test state
  int unsigned seed = 1;
  int windows = 300;
  int idle_percent = 15;
  int single_percent = 30;
  int nu_max = NU_MAX;
  bit directed_only = 1'b0;
  int errors = 0;
  int steps_sent = 0;
  int steps_checked = 0;
  int flush_checked = 0;
  int reads_checked = 0;
  int metrics_checked = 0;

  // Events of the review cases and of the clock shapes, counted for the summary
  int clipped_losers = 0;
  int start_clips = 0;
  int restarts_second = 0;
  int starts_second_only = 0;
  int known_starts_second = 0;
  int singles_second = 0;
  int singles_first = 0;
  int pairs = 0;
  int ends_first = 0;
  int ends_second = 0;
  int ties_first = 0;
  int ties_second = 0;
  int review_hits = 0;

  result_t expect_results[$];
  read_t expect_reads[$];
  metrics_t expect_metrics[$];

  task automatic report(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL: %s", message);
  endtask

  // Reference of the Decoding algorithm document, one step at a time
  int ref_metric[M_MAX];
  int ref_window_steps = 0;
  int ref_step = 0;

  function automatic int cost_of(bit label_bit, int llr);
    if (label_bit == 1'b0) return (llr < 0) ? -llr : 0;
    return (llr > 0) ? llr : 0;
  endfunction

  function automatic int branch_of(int q, int j, int a, int b);
    bit upper;
    upper = (mode == MODE_OUTER) ? lab_c[q][j][1] : lab_m[q][j];
    return cost_of(upper, a) + cost_of(lab_c[q][j][0], b);
  endfunction

  function automatic int clip(int value);
    return (value > PM_MAX) ? PM_MAX : value;
  endfunction

  // Apply one step to the reference and queue its expected results. A step taken by the
  // second position of a clock counts its ties apart.
  task automatic reference_step(step_t step, bit second_position, output int best);
    int states;
    int mu;
    int next_metric[M_MAX];
    result_t result;

    states = 1 << nu;
    if (step.first) begin
      for (int q = 0; q < M_MAX; q++) ref_metric[q] = (q == 0 || !step.known) ? 0 : PM_MAX;
      ref_window_steps = 0;
    end
    mu = PM_MAX;
    for (int q = 0; q < states; q++) if (ref_metric[q] < mu) mu = ref_metric[q];

    result.flush = 1'b0;
    result.first = step.first;
    result.step  = ref_step;
    result.win   = '0;
    for (int q = 0; q < M_MAX; q++) result.delta[q] = 0;
    for (int q = 0; q < states; q++) begin
      int candidate[2];
      int gap;
      int win;
      for (int j = 0; j < 2; j++) begin
        int source;
        source = (q >> 1) | (j << (nu - 1));
        candidate[j] = clip(ref_metric[source] + branch_of(q, j, step.a, step.b));
      end
      if (candidate[1] < candidate[0]) win = 1;
      else if (candidate[0] < candidate[1]) win = 0;
      else begin
        win = tie_pred1[q];
        if (second_position) ties_second++;
        else ties_first++;
      end
      gap = (candidate[0] > candidate[1]) ? candidate[0] - candidate[1] : candidate[1] - candidate[0];
      result.win[q] = win[0];
      result.delta[q] = (gap > REL_MAX) ? REL_MAX : gap;
      next_metric[q] = candidate[win] - mu;
      if (candidate[win] == 176 && candidate[1-win] == PM_MAX && nu == NU_W'(4) && ref_window_steps == 3) begin
        review_hits++;
      end
      if (candidate[1-win] == PM_MAX && candidate[win] > 192) begin
        if (ref_window_steps >= ((nu < 2) ? 2 : nu)) clipped_losers++;
        else start_clips++;
      end
    end
    for (int q = 0; q < states; q++) ref_metric[q] = next_metric[q];
    ref_window_steps++;

    best = 0;
    for (int q = 1; q < states; q++) if (ref_metric[q] < ref_metric[best]) best = q;
    if (step.last && mode == MODE_OUTER) best = 0;

    expect_results.push_back(result);
    expect_reads.push_back('{state: best, step: ref_step});
    ref_step++;
  endtask

  task automatic expect_metric_after();
    metrics_t entry;
    entry.states = 1 << nu;
    entry.step   = ref_step - 1;
    for (int q = 0; q < M_MAX; q++) entry.metric[q] = ref_metric[q];
    expect_metrics.push_back(entry);
  endtask

  // Queue the flush steps after a trellis end at state start
  task automatic reference_flush(int start);
    int state;
    state = start;
    for (int k = 0; k < FLUSH_STEPS; k++) begin
      result_t result;
      result.flush = 1'b1;
      result.first = 1'b0;
      result.step  = ref_step - 1;
      result.win   = {M_MAX{state[nu-1]}};
      for (int q = 0; q < M_MAX; q++) result.delta[q] = REL_MAX;
      expect_results.push_back(result);
      state = (state << 1) & ((1 << nu) - 1);
      expect_reads.push_back('{state: state, step: -1});
    end
  endtask

  // Check the outputs of every clock against the queues
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < STEPS; s++) begin
        if (xchg_step[s] && xchg_flush[s])
          report($sformatf("step and flush together at position %0d", s));
        if (xchg_step[s] || xchg_flush[s]) begin
          if (expect_results.size() == 0) begin
            report($sformatf(
                   "unexpected %s at position %0d", xchg_step[s] ? "step" : "flush step", s));
          end else begin
            result_t want;
            int states;
            want   = expect_results.pop_front();
            states = 1 << nu;
            if (want.flush != xchg_flush[s]) begin
              report($sformatf(
                     "step %0d position %0d: flush %0d, expected %0d",
                     want.step,
                     s,
                     xchg_flush[s],
                     want.flush
                     ));
            end else if (!want.flush && xchg_first[s] != want.first) begin
              report($sformatf(
                     "step %0d position %0d: first %0d, expected %0d",
                     want.step,
                     s,
                     xchg_first[s],
                     want.first
                     ));
            end
            for (int q = 0; q < states; q++) begin
              if (xchg_win[s][q] != want.win[q] || int'(xchg_delta[s][q]) != want.delta[q]) begin
                report($sformatf(
                       "%s %0d position %0d state %0d: win %0d delta %0d, expected %0d %0d",
                       want.flush ? "flush after step" : "step",
                       want.step,
                       s,
                       q,
                       xchg_win[s][q],
                       xchg_delta[s][q],
                       want.win[q],
                       want.delta[q]
                       ));
              end
            end
            if (want.flush) flush_checked++;
            else steps_checked++;
          end
        end
        if (read_valid[s]) begin
          if (expect_reads.size() == 0) begin
            report($sformatf("unexpected read at position %0d", s));
          end else begin
            read_t want;
            want = expect_reads.pop_front();
            if (int'(read_state[s]) != want.state) begin
              report($sformatf(
                     "read after step %0d position %0d: state %0d, expected %0d",
                     want.step,
                     s,
                     read_state[s],
                     want.state
                     ));
            end
            reads_checked++;
          end
        end
      end
      if (u_dut.acs_valid) begin
        if (expect_metrics.size() == 0) begin
          report("unexpected metric update");
        end else begin
          metrics_t want;
          want = expect_metrics.pop_front();
          for (int q = 0; q < want.states; q++) begin
            if (int'(u_dut.metric[q]) != want.metric[q]) begin
              report($sformatf(
                     "metric of state %0d after step %0d: %0d, expected %0d",
                     q,
                     want.step,
                     u_dut.metric[q],
                     want.metric[q]
                     ));
            end
          end
          metrics_checked++;
        end
      end
    end
  end

  // Drive one clock
  task automatic drive(step_t slot[STEPS], bit valid[STEPS], bit flush);
    for (int s = 0; s < STEPS; s++) begin
      step_valid[s] = valid[s];
      step_first[s] = valid[s] && slot[s].first;
      step_known_start[s] = valid[s] && slot[s].known;
      step_last[s] = valid[s] && slot[s].last;
      step_llr_a[s] = valid[s] ? llr_t'(slot[s].a) : llr_t'($urandom_range(0, 63));
      step_llr_b[s] = valid[s] ? llr_t'(slot[s].b) : llr_t'($urandom_range(0, 63));
    end
    step_flush = flush;
    @(negedge clk);
  endtask

  task automatic idle_clock();
    step_t slot[STEPS];
    bit valid[STEPS];
    for (int s = 0; s < STEPS; s++) valid[s] = 1'b0;
    drive(slot, valid, $urandom_range(0, 3) == 0);
  endtask

  // Play a list of steps, packing them into clocks of one or two steps at random places. A clock
  // ends at a last step, and every last step is followed by its flush.
  task automatic play(step_t steps[$], int idle_chance, int single_chance);
    int index;
    index = 0;
    while (index < steps.size()) begin
      step_t slot[STEPS];
      bit valid[STEPS];
      int best;
      int ended;
      for (int s = 0; s < STEPS; s++) valid[s] = 1'b0;
      if ($urandom_range(0, 99) < idle_chance) begin
        idle_clock();
        continue;
      end
      ended = -1;
      if (STEPS == 1) begin
        slot[0]  = steps[index];
        valid[0] = 1'b1;
        reference_step(steps[index], 1'b0, best);
        if (steps[index].last) ended = best;
        index++;
      end else begin
        bit take_pair;
        bit on_second;
        take_pair = !steps[index].last && index + 1 < steps.size() &&
            $urandom_range(0, 99) >= single_chance;
        on_second = !take_pair && $urandom_range(0, 1);
        if (take_pair) begin
          slot[0] = steps[index];
          slot[STEPS-1] = steps[index+1];
          valid[0] = 1'b1;
          valid[STEPS-1] = 1'b1;
          pairs++;
          if (steps[index+1].first) restarts_second++;
          if (steps[index+1].first && steps[index+1].known) known_starts_second++;
          if (steps[index+1].last) ends_second++;
          reference_step(steps[index], 1'b0, best);
          reference_step(steps[index+1], 1'b1, best);
          if (steps[index+1].last) ended = best;
          index += 2;
        end else begin
          slot[on_second]  = steps[index];
          valid[on_second] = 1'b1;
          if (on_second) singles_second++;
          else singles_first++;
          if (on_second && steps[index].first) starts_second_only++;
          if (on_second && steps[index].first && steps[index].known) known_starts_second++;
          if (steps[index].last) begin
            if (on_second) ends_second++;
            else ends_first++;
          end
          reference_step(steps[index], on_second, best);
          if (steps[index].last) ended = best;
          index++;
        end
      end
      expect_metric_after();
      drive(slot, valid, $urandom_range(0, 1));
      if (ended >= 0) flush_after(ended, idle_chance);
    end
  endtask

  // Send the flush clocks after a trellis end, with some idle clocks and spare flush clocks
  task automatic flush_after(int best, int idle_chance);
    int clocks_left;
    reference_flush(best);
    clocks_left = (FLUSH_STEPS + STEPS - 1) / STEPS + $urandom_range(0, 2);
    while (clocks_left > 0) begin
      step_t slot[STEPS];
      bit valid[STEPS];
      for (int s = 0; s < STEPS; s++) valid[s] = 1'b0;
      if ($urandom_range(0, 99) < idle_chance) begin
        drive(slot, valid, 1'b0);
      end else begin
        drive(slot, valid, 1'b1);
        clocks_left--;
      end
    end
  endtask

  // Draw an LLR of a profile: random, full magnitude, near ties, erasures, or mixed
  function automatic int draw_llr(int profile);
    unique case (profile)
      0: return $urandom_range(0, 62) - LLR_MAX;
      1: return $urandom_range(0, 1) ? LLR_MAX : -LLR_MAX;
      2: return ($urandom_range(0, 3) == 0) ? $urandom_range(0, 2) - 1 : 0;
      3: return 0;
      default:
      return ($urandom_range(
          0, 1
      ) ? $urandom_range(
          0, 62
      ) - LLR_MAX : ($urandom_range(
          0, 1
      ) ? LLR_MAX : -LLR_MAX));
    endcase
  endfunction

  // Load a random table of a random size and mode while the manager is idle
  task automatic load_table(int memory, siso_mode_e table_mode);
    for (int k = 0; k < 3; k++) idle_clock();
    mode = table_mode;
    nu = NU_W'(memory);
    tie_pred1 = M_MAX'($urandom());
    for (int q = 0; q < M_MAX; q++) begin
      for (int j = 0; j < 2; j++) begin
        lab_m[q][j] = 1'($urandom());
        lab_c[q][j] = 2'($urandom());
      end
    end
    for (int k = 0; k < 2; k++) idle_clock();
  endtask

  // Review case: from a known start with nu = 4, best paths of 10 and 20 after the first two
  // steps, a winner of 176 against a clipped 255 at step 4 in the one-step base (state 8)
  localparam int REVIEW_LABEL[M_MAX][2] = '{
      '{3, 0},
      '{1, 2},
      '{3, 3},
      '{3, 3},
      '{0, 1},
      '{2, 3},
      '{0, 1},
      '{2, 2},
      '{2, 0},
      '{3, 2},
      '{0, 0},
      '{3, 3},
      '{0, 0},
      '{3, 3},
      '{2, 2},
      '{3, 0}
  };
  localparam bit [M_MAX-1:0] REVIEW_TIE = 16'b0010_0011_0110_0110;
  localparam int REVIEW_LLR[4][2] = '{'{-28, 10}, '{27, 20}, '{-30, -31}, '{29, -31}};

  task automatic review_known_start(int lead, bit end_trellis);
    step_t steps[$];
    step_t step;
    int seen;
    for (int k = 0; k < 3; k++) idle_clock();
    mode = MODE_OUTER;
    nu = NU_W'(4);
    tie_pred1 = REVIEW_TIE;
    for (int q = 0; q < M_MAX; q++) begin
      for (int j = 0; j < 2; j++) begin
        lab_m[q][j] = 1'b0;
        lab_c[q][j] = 2'(REVIEW_LABEL[q][j]);
      end
    end
    for (int k = 0; k < 2; k++) idle_clock();

    // Lead in with a random window, so the known start can fall on either position
    for (int k = 0; k < lead; k++) begin
      step = '{first: k == 0, known: 1'b0, last: 1'b0, a: draw_llr(0), b: draw_llr(0)};
      steps.push_back(step);
    end
    for (int k = 0; k < 4; k++) begin
      step = '{
          first: k == 0,
          known: 1'b1,
          last: 1'b0,
          a: REVIEW_LLR[k][0],
          b: REVIEW_LLR[k][1]
      };
      steps.push_back(step);
    end
    for (int k = 0; k < 6; k++) begin
      step = '{
          first: 1'b0,
          known: 1'b1,
          last: end_trellis && k == 5,
          a: draw_llr(1),
          b: draw_llr(1)
      };
      steps.push_back(step);
    end
    seen = review_hits;
    play(steps, 0, 0);
    if (review_hits == seen) report("the known start review case did not reach its clipped loser");
  endtask

  // Review case: a loser clipped at 255 against a winner above 192 after the metrics settle.
  // Every edge that shifts in a 1 costs both LLRs, so with LLRs of +31 the metric of a state is
  // 62 times its number of ones, and state 15 keeps 248 against a clipped 310.
  task automatic review_steady_clip();
    int seen;
    seen = clipped_losers;
    for (int round = 0; round < 8; round++) begin
      step_t steps[$];
      load_table(4, siso_mode_e'(round & 1));
      for (int q = 0; q < M_MAX; q++) begin
        for (int j = 0; j < 2; j++) begin
          lab_m[q][j] = 1'(q);
          lab_c[q][j] = {1'(q), 1'(q)};
        end
      end
      for (int k = 0; k < 2; k++) idle_clock();
      for (int k = 0; k < 120; k++) begin
        step_t step;
        bit noisy;
        noisy = $urandom_range(0, 9) == 0;
        step = '{
            first: k == 0,
            known: round[1],
            last: k == 119,
            a: noisy ? draw_llr(0) : LLR_MAX,
            b: noisy ? draw_llr(0) : LLR_MAX
        };
        steps.push_back(step);
      end
      play(steps, 5, single_percent);
    end
    if (clipped_losers < seen + 20) begin
      report($sformatf(
             "only %0d settled losers clipped against a winner above 192", clipped_losers - seen));
    end
  endtask

  // Random windows: back to back or ended with a flush, any length, every size and mode
  task automatic random_windows();
    int window;
    window = 0;
    while (window < windows) begin
      step_t steps[$];
      int count;
      int memory;
      memory = $urandom_range(1, nu_max);
      load_table(memory, siso_mode_e'($urandom_range(0, 1)));
      count = $urandom_range(1, 4);
      for (int w = 0; w < count && window < windows; w++, window++) begin
        int length;
        int profile;
        bit known;
        bit end_trellis;
        length = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) :
            $urandom_range(1, WINDOW_STEPS_MAX);
        profile = $urandom_range(0, PROFILES - 1);
        known = $urandom_range(0, 1);
        end_trellis = (w == count - 1) ? $urandom_range(0, 1) : $urandom_range(0, 3) == 0;
        for (int k = 0; k < length; k++) begin
          step_t step;
          step = '{
              first: k == 0,
              known: known,
              last: end_trellis && k == length - 1,
              a: draw_llr(profile),
              b: draw_llr(profile)
          };
          steps.push_back(step);
        end
        if ((window + 1) % 50 == 0) begin
          $display("rsc_metric_tb: window %0d of %0d, %0d steps sent, %0d errors", window + 1,
                   windows, steps_sent + steps.size(), errors);
        end
      end
      steps_sent += steps.size();
      play(steps, idle_percent, single_percent);
    end
  endtask

  initial begin : main
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("windows=%d", windows));
    void'($value$plusargs("idle=%d", idle_percent));
    void'($value$plusargs("single=%d", single_percent));
    void'($value$plusargs("nu_max=%d", nu_max));
    directed_only = $test$plusargs("directed");
    void'($urandom(seed));
    $display("rsc_metric_tb: STEPS %0d seed %0d windows %0d idle %0d%% single %0d%%", STEPS, seed,
             windows, idle_percent, single_percent);

    rst_n = 1'b0;
    step_valid = '0;
    step_first = '0;
    step_known_start = '0;
    step_last = '0;
    step_flush = 1'b0;
    step_llr_a = '0;
    step_llr_b = '0;
    mode = MODE_INNER;
    nu = NU_W'(1);
    tie_pred1 = '0;
    lab_m = '0;
    lab_c = '0;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;

    // Run the review cases with the known start at every offset, then the random windows
    $display("rsc_metric_tb: review case of a known start, nu 4");
    for (int lead = 0; lead < 4; lead++) begin
      review_known_start(lead, lead[0]);
    end
    $display("rsc_metric_tb: review case of settled losers clipped at 255");
    review_steady_clip();
    if (!directed_only) random_windows();

    repeat (DRAIN_CLOCKS) idle_clock();
    if (expect_results.size() != 0 || expect_reads.size() != 0 || expect_metrics.size() != 0) begin
      report($sformatf(
             "%0d results, %0d reads and %0d metric sets never came",
             expect_results.size(),
             expect_reads.size(),
             expect_metrics.size()
             ));
    end

    $display("rsc_metric_tb: %0d steps, %0d flush steps, %0d reads, %0d metric sets checked",
             steps_checked, flush_checked, reads_checked, metrics_checked);
    $display(
        "rsc_metric_tb: clocks of two steps %0d, first only %0d, second only %0d, second starting a window %0d",
        pairs, singles_first, singles_second, restarts_second);
    $display(
        "rsc_metric_tb: windows started by a second-only clock %0d, known starts on the second position %0d",
        starts_second_only, known_starts_second);
    $display("rsc_metric_tb: trellis ends on the first position %0d, on the second %0d",
             ends_first, ends_second);
    $display("rsc_metric_tb: ties on the first position %0d, on the second %0d", ties_first,
             ties_second);
    $display(
        "rsc_metric_tb: losers clipped against a winner above 192, settled %0d, near a start %0d",
        clipped_losers, start_clips);
    if (errors == 0 && steps_checked > 0) begin
      $display("PASS: rsc_metric_tb");
    end else begin
      $display("FAIL: rsc_metric_tb, %0d errors", errors);
    end
    $finish;
  end

endmodule
