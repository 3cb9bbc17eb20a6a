// SISO engine testbench

module rsc_siso_tb
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_LARGE,
    parameter int unsigned STEPS = 1
);

  localparam int unsigned WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned RESET_CLOCKS = 3;
  localparam int unsigned DRAIN_CLOCKS = 200;
  localparam int unsigned QUIET_CLOCKS = 10;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned SMOKE_WINDOWS = 60;
  localparam int unsigned SMOKE_STEPS_MAX = 90;
  localparam int unsigned SMOKE_FLUSH_MAX = 40;
  localparam int DEPTH = TB_DEPTH;
  localparam int RESULT_CLOCKS = 22;
  localparam byte LINE_FEED = 8'h0a;
  localparam byte CARRIAGE_RETURN = 8'h0d;

  typedef logic [SISO_TAG_W-1:0] tag_t;

  typedef struct {
    bit valid;
    bit first;
    bit known;
    bit last;
    bit flush;
    int a;
    int b;
    int step;
  } line_t;

  typedef struct {
    int step;
    int hm;
    int hc1;
    int hc0;
    int ext_a;
    int ext_b;
  } result_t;

  logic clk;
  logic rst_n;
  rsc_siso_if #(.STEPS(STEPS)) siso ();

  rsc_siso_engine #(
      .STEPS(STEPS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .siso (siso)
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
  string out_dir;
  string suite = "";
  int unsigned seed = 1;
  int idle_percent = 20;
  int windows = SMOKE_WINDOWS;
  int reconfig_windows = 6;
  int steps_max = SMOKE_STEPS_MAX;
  int nu_max = NU_MAX;
  bit do_reset = 1'b0;
  bit smoke = 1'b0;
  bit check_latency = 1'b0;
  int entry_clock[int];
  int entry_slot[int];
  int latency_errors = 0;
  line_t lines[$];
  result_t expected[$];
  int received = 0;
  int mismatches = 0;
  int errors = 0;

  // Clock kinds of the packed stream
  int full_clocks = 0;
  int first_only_clocks = 0;
  int second_only_known_starts = 0;
  int second_only_open_starts = 0;
  int second_only_middles = 0;
  int second_only_last_ends = 0;
  int second_only_open_ends = 0;

  // Check that every result leaves a fixed number of clocks after its step, in its step's slot
  always @(posedge clk) begin
    for (int s = 0; s < STEPS; s++) begin
      if (rst_n && check_latency && siso.out_valid[s]) begin
        int step;
        step = int'(siso.out_tag[s]);
        if (!entry_clock.exists(step)) begin
          latency_errors++;
          $display("latency: result %0d for step %0d that never entered", s, step);
        end else if (clocks - entry_clock[step] != RESULT_CLOCKS || s != entry_slot[step]) begin
          latency_errors++;
          if (latency_errors <= MAX_REPORTS) begin
            $display("latency: step %0d of slot %0d left after %0d clocks in result %0d", step,
                     entry_slot[step], clocks - entry_clock[step], s);
          end
        end
      end
    end
    for (int s = 0; s < STEPS; s++) begin
      if (rst_n && siso.in_valid[s]) begin
        entry_clock[int'(siso.in_tag[s])] = clocks;
        entry_slot[int'(siso.in_tag[s])]  = s;
      end
    end
  end

  // Compare every delivered step in order, result 0 of a clock before result 1
  always @(posedge clk) begin
    for (int s = 0; s < STEPS; s++) begin
      if (rst_n && siso.out_valid[s] && smoke) begin
        received++;
      end else if (rst_n && siso.out_valid[s]) begin
        result_t want;
        result_t got;
        got.step = int'(siso.out_tag[s]);
        got.hm = int'(siso.out_hard_m[s]);
        got.hc1 = int'(siso.out_hard_c[s][1]);
        got.hc0 = int'(siso.out_hard_c[s][0]);
        got.ext_a = int'(siso.out_ext_a[s]);
        got.ext_b = int'(siso.out_ext_b[s]);
        received++;
        if (expected.size() == 0) begin
          mismatches++;
          if (mismatches <= MAX_REPORTS) begin
            $display("mismatch: unexpected output for step %0d in result %0d", got.step, s);
          end
        end else begin
          want = expected.pop_front();
          if (got.step != want.step || got.hm != want.hm || got.hc1 != want.hc1 ||
              got.hc0 != want.hc0 || got.ext_a != want.ext_a || got.ext_b != want.ext_b) begin
            mismatches++;
            if (mismatches <= MAX_REPORTS) begin
              $display(
                  "mismatch: result %0d step %0d hm %0d hc1 %0d hc0 %0d ext %0d %0d, expected step %0d hm %0d hc1 %0d hc0 %0d ext %0d %0d",
                  s, got.step, got.hm, got.hc1, got.hc0, got.ext_a, got.ext_b, want.step, want.hm,
                  want.hc1, want.hc0, want.ext_a, want.ext_b);
            end
          end
        end
      end
    end
  end

  // Bus drive helpers
  task automatic drive_idle();
    siso.in_valid <= '0;
    siso.in_first <= '0;
    siso.in_known_start <= '0;
    siso.in_last <= '0;
    siso.in_flush <= 1'b0;
    siso.in_llr_a <= '0;
    siso.in_llr_b <= '0;
    siso.in_tag <= '0;
    @(posedge clk);
  endtask

  // Drive one clock, a line per step slot. A flush clock carries its flag in slot 0.
  task automatic drive_clock(line_t slot[STEPS]);
    logic [STEPS-1:0] valid;
    logic [STEPS-1:0] first;
    logic [STEPS-1:0] known;
    logic [STEPS-1:0] last;
    llr_t [STEPS-1:0] llr_a;
    llr_t [STEPS-1:0] llr_b;
    logic [STEPS-1:0][SISO_TAG_W-1:0] tag;
    for (int s = 0; s < STEPS; s++) begin
      valid[s] = slot[s].valid;
      first[s] = slot[s].first;
      known[s] = slot[s].known;
      last[s]  = slot[s].last;
      llr_a[s] = llr_t'(slot[s].a);
      llr_b[s] = llr_t'(slot[s].b);
      tag[s]   = tag_t'(slot[s].step);
    end
    siso.in_valid <= valid;
    siso.in_first <= first;
    siso.in_known_start <= known;
    siso.in_last <= last;
    siso.in_flush <= slot[0].flush;
    siso.in_llr_a <= llr_a;
    siso.in_llr_b <= llr_b;
    siso.in_tag <= tag;
    @(posedge clk);
  endtask

  task automatic random_idle();
    if ($urandom_range(99) < idle_percent) begin
      repeat ($urandom_range(4, 1)) drive_idle();
    end
  endtask

  // Pick the slots of a step: 0 both with the next step, 1 the first slot alone, 2 the second alone
  function automatic int pick_kind(bit can_pair, bit at_start);
    int draw;
    draw = int'($urandom_range(99));
    if (!can_pair) begin
      return (draw < 50) ? 1 : 2;
    end else if (at_start) begin
      return (draw < 40) ? 0 : (draw < 60) ? 1 : 2;
    end
    return (draw < 60) ? 0 : (draw < 80) ? 1 : 2;
  endfunction

  // Steps that follow a line in its window, counted up to a limit
  function automatic int steps_after(int index, int stop, int limit);
    int count;
    count = 0;
    while (count < limit && index + count + 1 < stop && lines[index+count+1].valid &&
           !lines[index+count+1].first) begin
      count++;
    end
    return count;
  endfunction

  // Drive lines from up to stop in clocks of up to STEPS steps. A flush clock takes STEPS flush
  // lines. For the latency check a single step inside a window comes at least DEPTH steps after
  // the window start or the previous single step and DEPTH steps before the window end, as in
  // the decode schedule.
  task automatic drive_lines(int from, int stop);
    int index;
    int single_at;
    index = from;
    single_at = from;
    while (index < stop) begin
      line_t slot[STEPS];
      line_t line;
      int kind;
      int taken;
      bit can_pair;

      if (index > from) begin
        random_idle();
      end
      taken = index;
      line  = lines[index];
      slot  = '{default: '{default: 0}};
      kind  = 1;
      if (STEPS > 1 && line.valid) begin
        can_pair = index + 1 < stop && lines[index+1].valid && !lines[index+1].first;
        kind = pick_kind(can_pair, line.first);
        if (line.first) begin
          single_at = index;
        end else if (check_latency && kind != 0 && can_pair) begin
          if (index - single_at < DEPTH || steps_after(index, stop, DEPTH) < DEPTH) begin
            kind = 0;
          end else begin
            single_at = index;
          end
        end
      end
      if (kind == 2) begin
        slot[STEPS-1] = line;
        if (line.first && line.known) begin
          second_only_known_starts++;
        end else if (line.first) begin
          second_only_open_starts++;
        end else if (line.last) begin
          second_only_last_ends++;
        end else if (index + 1 >= stop || !lines[index+1].valid || lines[index+1].first) begin
          second_only_open_ends++;
        end else begin
          second_only_middles++;
        end
      end else begin
        slot[0] = line;
      end
      index++;
      if (STEPS > 1 && kind == 0) begin
        slot[STEPS-1] = lines[index];
        index++;
        full_clocks++;
      end else if (STEPS > 1 && line.valid) begin
        if (kind == 1) begin
          first_only_clocks++;
        end
      end else if (STEPS > 1 && line.flush && index < stop && lines[index].flush) begin
        index++;
      end
      drive_clock(slot);
      if (index / 1000 != taken / 1000) begin
        $display("progress: %0d of %0d lines, %0d outputs checked", index, lines.size(), received);
      end
    end
  endtask

  // Require every clock kind of a packed stream
  task automatic check_kinds();
    if (STEPS > 1) begin
      $display("clocks: %0d full, %0d first only", full_clocks, first_only_clocks);
      $display(
          "clocks: second only %0d at a known start, %0d at an open start, %0d inside, %0d at a last step, %0d at an open end",
          second_only_known_starts, second_only_open_starts, second_only_middles,
          second_only_last_ends, second_only_open_ends);
      if (full_clocks == 0 || first_only_clocks == 0 || second_only_known_starts == 0 ||
          second_only_middles == 0 || second_only_last_ends == 0) begin
        errors++;
        $display("error: a clock kind was never driven");
      end
    end
  endtask

  task automatic apply_reset();
    siso.in_valid <= '0;
    siso.in_first <= '0;
    siso.in_known_start <= '0;
    siso.in_last <= '0;
    siso.in_flush <= 1'b0;
    rst_n <= 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // File readers
  function automatic string cfg_value(string path, string key);
    int fd;
    string text;
    string name;
    string value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1, "missing vectors");
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      int split;
      split = -1;
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == "=" && split < 0) begin
          split = i;
        end
      end
      if (split > 0) begin
        name  = text.substr(0, split - 1);
        value = text.substr(split + 1, text.len() - 1);
        while (value.len() > 0 && (value[value.len()-1] == LINE_FEED || value[value.len()-1] == CARRIAGE_RETURN)) begin
          value = value.substr(0, value.len() - 2);
        end
        if (name == key) begin
          $fclose(fd);
          return value;
        end
      end
    end
    $fclose(fd);
    $display("FAIL: key %s missing in %s", key, path);
    $fatal(1, "missing key");
    return "";
  endfunction

  task automatic read_vectors(string dir);
    int fd;
    int count;
    int step;
    line_t line;
    result_t result;
    trellis_t trellis;
    string text;

    siso.mode = cfg_value({dir, "/cfg.txt"}, "mode_bit").atoi() != 0 ? MODE_OUTER : MODE_INNER;
    siso.rule = cfg_value({dir, "/cfg.txt"}, "rule_bit").atoi() != 0 ? RULE_BATTAIL :
        RULE_HAGENAUER;
    siso.scale = SCALE_W'(cfg_value({dir, "/cfg.txt"}, "scale").atoi());
    text = cfg_value({dir, "/cfg.txt"}, "trellis");
    void'($sscanf(text, "0x%h", trellis));
    siso.trellis = trellis;
    $display("vectors: %s code %s nu %0d rule %s scale %0d profile %s", cfg_value({dir, "/cfg.txt"
                                                                                  }, "mode"),
             cfg_value({dir, "/cfg.txt"}, "code"), trellis.nu, cfg_value({dir, "/cfg.txt"}, "rule"
             ), siso.scale, cfg_value({dir, "/cfg.txt"}, "profile"));

    fd = $fopen({dir, "/steps.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s/steps.txt", dir);
      $fatal(1, "missing vectors");
    end
    step = 0;
    while (!$feof(
        fd
    )) begin
      int valid, first, known, last, flush;
      count =
          $fscanf(fd, "%d %d %d %d %d %d %d\n", valid, first, known, last, flush, line.a, line.b);
      if (count == 7) begin
        line.valid = valid != 0;
        line.first = first != 0;
        line.known = known != 0;
        line.last  = last != 0;
        line.flush = flush != 0;
        line.step  = line.valid ? step : 0;
        if (line.valid) begin
          step++;
        end
        lines.push_back(line);
      end else if (count > 0) begin
        $display("FAIL: malformed line in steps.txt");
        $fatal(1, "bad vectors");
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s/expected.txt", dir);
      $fatal(1, "missing vectors");
    end
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d\n",
          result.step,
          result.hm,
          result.hc1,
          result.hc0,
          result.ext_a,
          result.ext_b
      );
      if (count == 6) begin
        expected.push_back(result);
      end else if (count > 0) begin
        $display("FAIL: malformed line in expected.txt");
        $fatal(1, "bad vectors");
      end
    end
    $fclose(fd);

    if (lines.size() != cfg_value(
            {dir, "/cfg.txt"}, "lines"
        ).atoi() || expected.size() != cfg_value(
            {dir, "/cfg.txt"}, "outputs"
        ).atoi()) begin
      $display("FAIL: vector files do not match cfg.txt");
      $fatal(1, "bad vectors");
    end
    $display("vectors: %0d lines, %0d expected outputs", lines.size(), expected.size());
  endtask

  // Pick a reset point inside a window that has a later window
  function automatic int reset_point();
    int starts[$];
    int from;
    int to;
    for (int i = 0; i < lines.size(); i++) begin
      if (lines[i].valid && lines[i].first) begin
        starts.push_back(i);
      end
    end
    if (starts.size() < 2) begin
      return -1;
    end
    from = starts[0] + 1;
    to   = starts[starts.size()-1] - 1;
    return (to > from) ? int'($urandom_range(to, from)) : -1;
  endfunction

  // Replay the model vectors of one case
  task automatic run_case(string dir);
    int reset_at;
    int index;
    int dropped;

    lines.delete();
    expected.delete();
    read_vectors(dir);
    reset_at = do_reset ? reset_point() : -1;
    apply_reset();

    // A step enters in the first cycle after reset
    if (reset_at < 0) begin
      drive_lines(0, lines.size());
    end else begin
      drive_lines(0, reset_at);
      $display("reset: at line %0d", reset_at);
      apply_reset();
      index = reset_at;
      while (index < lines.size() && !(lines[index].valid && lines[index].first)) begin
        index++;
      end
      dropped = 0;
      while (expected.size() > 0 && expected[0].step < lines[index].step) begin
        void'(expected.pop_front());
        dropped++;
      end
      $display("reset: resuming at step %0d, %0d outputs of the interrupted window dropped",
               lines[index].step, dropped);
      drive_lines(index, lines.size());
    end
    repeat (DRAIN_CLOCKS) drive_idle();

    if (expected.size() != 0) begin
      errors++;
      $display("error: %0d expected outputs never arrived, next step %0d", expected.size(),
               expected[0].step);
    end
    $display("checked %0d outputs, %0d mismatches", received, mismatches);
  endtask

  // Run every case listed in cases.txt, or the output folder as one case
  task automatic run_vectors();
    int fd;
    string name;
    string command;

    // Make the model vectors of a named suite
    if (suite != "") begin
      command = $sformatf("python3 dv/siso/siso_vectors.py %s %0d %s", suite, seed, out_dir);
      $display("vectors: %s", command);
      if ($system(command) != 0) begin
        $display("FAIL: vector generation failed");
        $fatal(1, "no vectors");
      end
    end

    fd = $fopen({out_dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      run_case(out_dir);
    end else begin
      while ($fscanf(
          fd, "%s\n", name
      ) == 1) begin
        $display("case: %s", name);
        run_case({out_dir, "/", name});
      end
      $fclose(fd);
    end
  endtask

  // Random configurations for the smoke run
  function automatic trellis_t random_trellis(int nu);
    trellis_t trellis;
    trellis = '0;
    trellis.valid = 1'b1;
    trellis.nu = NU_W'(nu);
    for (int q = 0; q < (1 << nu); q++) begin
      trellis.tie_pred1[q] = 1'($urandom_range(1));
      for (int j = 0; j < 2; j++) begin
        trellis.lab_m[q][j] = 1'($urandom_range(1));
        trellis.lab_c[q][j] = 2'($urandom_range(3));
      end
    end
    return trellis;
  endfunction

  function automatic int random_llr(int profile);
    case (profile)
      0: return $urandom_range(62) - 31;
      1: return ($urandom_range(1) != 0) ? 31 : -31;
      2: return 0;
      default: return $urandom_range(2) - 1;
    endcase
  endfunction

  // Deliveries of one uninterrupted window
  function automatic int window_outputs(int steps, bit last, int flushes);
    int count;
    int stages;
    count  = (steps >= DEPTH) ? steps - (DEPTH - 1) : 0;
    stages = (flushes < DEPTH - 1) ? flushes : DEPTH - 1;
    if (last) begin
      for (int f = 1; f <= stages; f++) begin
        if (steps - 1 - (DEPTH - 1 - f) >= 0) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  task automatic run_smoke();
    int step;
    int want;
    int reset_window;
    line_t line;

    step = 0;
    want = 0;
    reset_window = do_reset ? int'($urandom_range(windows - 2, 1)) : -1;
    $display(
        "smoke: %0d windows of up to %0d steps, nu up to %0d, new configuration every %0d windows",
        windows, steps_max, nu_max, reconfig_windows);
    apply_reset();

    for (int window = 0; window < windows; window++) begin
      int steps;
      int flushes;
      int profile;
      bit last;
      bit known;

      // Change the configuration between windows while the engine is quiet
      if (window % reconfig_windows == 0) begin
        repeat (QUIET_CLOCKS) drive_idle();
        siso.mode <= ($urandom_range(1) != 0) ? MODE_OUTER : MODE_INNER;
        siso.rule <= ($urandom_range(1) != 0) ? RULE_BATTAIL : RULE_HAGENAUER;
        siso.scale <= SCALE_W'($urandom_range(SCALE_ONE));
        siso.trellis <= random_trellis(int'($urandom_range(nu_max, 1)));
        drive_idle();
      end

      steps = int'($urandom_range(steps_max, 1));
      last = 1'($urandom_range(1));
      known = 1'($urandom_range(1));
      flushes = last ? STEPS * int'($urandom_range(SMOKE_FLUSH_MAX)) : 0;
      profile = int'($urandom_range(3));

      // Build the step and flush lines of the window
      lines.delete();
      for (int k = 0; k < steps; k++) begin
        line.valid = 1'b1;
        line.first = k == 0;
        line.known = known;
        line.last = last && k == steps - 1;
        line.flush = 1'b0;
        line.a = random_llr(profile);
        line.b = random_llr(profile);
        line.step = step++;
        lines.push_back(line);
      end
      line = '{default: 0};
      line.flush = 1'b1;
      for (int f = 0; f < flushes; f++) begin
        lines.push_back(line);
      end

      if (window == reset_window) begin
        drive_lines(0, steps / 2);
        $display("reset: inside window %0d at step %0d", window, steps / 2);
        apply_reset();
      end else begin
        drive_lines(0, lines.size());
        want += window_outputs(steps, last, flushes);
      end
      if ((window + 1) % ((windows + 5) / 6) == 0) begin
        $display("progress: %0d of %0d windows, %0d outputs", window + 1, windows, received);
      end
    end
    repeat (DRAIN_CLOCKS) drive_idle();

    // Outputs before the reset are counted separately, so only check without one
    if (reset_window < 0 && received != want) begin
      errors++;
      $display("error: %0d outputs where %0d were expected", received, want);
    end
    $display("smoke: %0d outputs delivered", received);
  endtask

  initial begin
    rst_n = 1'b0;
    siso.mode = MODE_INNER;
    siso.rule = RULE_HAGENAUER;
    siso.scale = '0;
    siso.trellis = '0;
    siso.in_valid = '0;
    siso.in_first = '0;
    siso.in_known_start = '0;
    siso.in_last = '0;
    siso.in_flush = 1'b0;
    siso.in_end = '0;
    siso.kill = 1'b0;
    siso.in_llr_a = '0;
    siso.in_llr_b = '0;
    siso.in_tag = '0;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("idle=%d", idle_percent));
    void'($value$plusargs("windows=%d", windows));
    void'($value$plusargs("reconfig=%d", reconfig_windows));
    void'($value$plusargs("steps=%d", steps_max));
    void'($value$plusargs("nu_max=%d", nu_max));
    void'($value$plusargs("suite=%s", suite));
    do_reset = $test$plusargs("reset");
    smoke = $test$plusargs("smoke");
    check_latency = STEPS > 1 && $test$plusargs("latency");
    if (!$value$plusargs("out=%s", out_dir)) begin
      out_dir = ".";
    end
    void'($urandom(seed));
    $display("rsc_siso_tb: S %0d STEPS %0d seed %0d idle %0d%% reset %0d %s", S, STEPS, seed,
             idle_percent, do_reset, smoke ? "smoke" : out_dir);

    if (smoke) begin
      run_smoke();
    end else begin
      run_vectors();
    end
    check_kinds();
    if (check_latency) begin
      $display("latency: %0d results off %0d clocks or off their step's slot", latency_errors,
               RESULT_CLOCKS);
      errors += latency_errors;
    end

    if (errors == 0 && mismatches == 0) begin
      $display("PASS: rsc_siso_tb");
      $finish;
    end else begin
      $display("FAIL: rsc_siso_tb, %0d mismatches, %0d errors", mismatches, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
