// Max-log-MAP engine testbench

module rsc_map_tb
  import rsc_pkg::*;
  import rsc_tb_util_pkg::*;
#(
    parameter int unsigned S = S_LARGE,
    parameter int unsigned STEPS = 1
);

  localparam longint unsigned WATCHDOG_CLOCKS = 20_000_000;
  localparam int unsigned RESET_CLOCKS = 3;
  localparam int unsigned QUIET_CLOCKS = 8;
  // A result leaves 4L steps of ticks plus the pipeline after its group of STEPS steps, which in
  // a stream without gaps is a fixed number of clocks after the step, in the slot of the step
  localparam int unsigned DELAY_ADVANCES = 4 * MAP_WINDOW / STEPS;
  localparam int unsigned PIPELINE_CLOCKS = 9;
  localparam int unsigned GRID_CLOCKS = DELAY_ADVANCES + PIPELINE_CLOCKS + (STEPS - 1);
  localparam int unsigned DRAIN_LIMIT = DELAY_ADVANCES + PIPELINE_CLOCKS + 64;
  // Busy falls the clock after the last result, and within this many clocks of a kill or reset
  localparam int unsigned BUSY_TAIL = 4;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned STREAM_W = 16;

  typedef logic [SISO_TAG_W-1:0] tag_t;

  typedef struct {
    byte op;
    int  count;
    int  slot;
    int  stream;
    bit  first;
    bit  known;
    bit  last;
    bit  stream_end;
    int  a;
    int  b;
    int  tag;
  } line_t;

  typedef struct {
    int stream;
    int tag;
    int hm;
    int hc1;
    int hc0;
    int ext_a;
    int ext_b;
  } result_t;

  logic clk;
  longint unsigned cycle;
  logic rst_n;
  rsc_siso_if #(.STEPS(STEPS)) siso ();

  rsc_tb_clock #(
      .MAX_CYCLES(WATCHDOG_CLOCKS)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  rsc_map_engine #(
      .STEPS(STEPS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .siso (siso)
  );

  // Test state
  string out_dir;
  string suite;
  string case_name;
  int unsigned seed;
  int idle_percent = 10;
  int single_percent = 30;
  line_t lines[$];
  result_t expected[$];
  result_t pending[$];
  int next_expected;
  logic [STEPS-1:0][STREAM_W-1:0] drive_stream;
  int stream_steps;
  int stream_taken;
  int stream_phase;
  bit stream_gap;
  int arrival_cycle[$];
  int arrival_slot[$];
  int grid_checked = 0;
  int end_slot;
  int grid_streams[STEPS][STEPS];
  bit stream_open;
  bit stream_ended;
  int first_cycle;
  int end_cycle;
  int advance_cycle[$];
  int busy_tail;
  bit busy_reported;
  int errors = 0;
  int checked = 0;
  int dropped = 0;
  int streams = 0;
  int single_clocks = 0;
  int full_clocks = 0;
  int drain_min = 0;
  int drain_max = 0;
  string drop_reason = "before any stream";

  function automatic void error(string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("error: case %s cycle %0d: %s", case_name, cycle, text);
    end
  endfunction

  // Drop what an earlier stream still owes
  function automatic void drop_pending(string reason);
    if (pending.size() > 0) begin
      $display("drop: case %s cycle %0d: %0d results of stream %0d dropped at %s", case_name,
               cycle, pending.size(), pending[0].stream, reason);
    end
    dropped += pending.size();
    pending.delete();
    stream_open   = 1'b0;
    stream_ended  = 1'b0;
    busy_reported = 1'b0;
    advance_cycle.delete();
    drop_reason = reason;
  endfunction

  // Queue the results of a stream at its first step
  function automatic void open_stream(int stream);
    drop_pending($sformatf("the first step of stream %0d", stream));
    while (next_expected < expected.size() && expected[next_expected].stream < stream) begin
      next_expected++;
    end
    while (next_expected < expected.size() && expected[next_expected].stream == stream) begin
      pending.push_back(expected[next_expected]);
      next_expected++;
    end
    stream_steps = pending.size();
    stream_taken = 0;
    stream_gap   = 1'b0;
    arrival_cycle.delete();
    arrival_slot.delete();
    stream_open = 1'b1;
    first_cycle = int'(cycle);
    streams++;
  endfunction

  // A result takes the slot of its step. At two steps a clock the first result of a group that
  // spans two clocks leaves at once and every other result one clock later.
  function automatic void compare(result_t want, int slot);
    int got_tag;
    int step;
    int group;
    int wait_clocks;
    step = stream_steps - pending.size() - 1;
    group = step / STEPS;
    wait_clocks = (STEPS == 1 || (stream_phase == 1 && step % STEPS == 0)) ? 0 : 1;
    if (advance_cycle.size() <= group + DELAY_ADVANCES) begin
      error($sformatf(
            "stream %0d step %0d leaves before %0d ticks", want.stream, step, DELAY_ADVANCES));
    end else if (int'(cycle) != advance_cycle[group+DELAY_ADVANCES] + PIPELINE_CLOCKS + wait_clocks) begin
      error($sformatf(
            "stream %0d step %0d leaves %0d clocks after its %0dth tick, not %0d",
            want.stream,
            step,
            int'(cycle) - advance_cycle[group+DELAY_ADVANCES],
            DELAY_ADVANCES,
            PIPELINE_CLOCKS + wait_clocks
            ));
    end
    if (slot != (step + stream_phase) % STEPS) begin
      error($sformatf(
            "stream %0d step %0d leaves as result %0d of its clock", want.stream, step, slot));
    end
    if (!stream_gap && step < arrival_cycle.size()) begin
      grid_checked++;
      if (int'(cycle) - arrival_cycle[step] != GRID_CLOCKS || slot != arrival_slot[step]) begin
        error($sformatf(
              "stream %0d step %0d of slot %0d leaves in slot %0d %0d clocks after it, not %0d",
              want.stream,
              step,
              arrival_slot[step],
              slot,
              int'(cycle) - arrival_cycle[step],
              GRID_CLOCKS
              ));
      end
    end
    got_tag = int'(siso.out_tag[slot]);
    if (got_tag != want.tag || int'(siso.out_hard_m[slot]) != want.hm ||
        int'(siso.out_hard_c[slot][1]) != want.hc1 || int'(siso.out_hard_c[slot][0]) != want.hc0 ||
        int'(siso.out_ext_a[slot]) != want.ext_a || int'(siso.out_ext_b[slot]) != want.ext_b) begin
      error($sformatf(
            "stream %0d step %0d: tag %06h hm %0d hc1 %0d hc0 %0d ext %0d %0d, model tag %06h hm %0d hc1 %0d hc0 %0d ext %0d %0d",
            want.stream,
            step,
            got_tag,
            siso.out_hard_m[slot],
            siso.out_hard_c[slot][1],
            siso.out_hard_c[slot][0],
            siso.out_ext_a[slot],
            siso.out_ext_b[slot],
            want.tag,
            want.hm,
            want.hc1,
            want.hc0,
            want.ext_a,
            want.ext_b
            ));
    end
  endfunction

  // Check every result, and busy, at every clock edge, the earlier step of a clock first
  always @(posedge clk) begin
    if (rst_n) begin
      bit ended_before;
      bit ticked;

      for (int slot = 0; slot < STEPS; slot++) begin
        if (siso.out_valid[slot]) begin
          checked++;
          if (pending.size() == 0) begin
            error($sformatf("result with tag %06h after %s", siso.out_tag[slot], drop_reason));
          end else begin
            result_t want;
            want = pending.pop_front();
            compare(want, slot);
            if (pending.size() == 0 && stream_ended) begin
              int drain;
              drain = int'(cycle) - end_cycle;
              drain_min = (drain_min == 0 || drain < drain_min) ? drain : drain_min;
              drain_max = (drain > drain_max) ? drain : drain_max;
              if (!stream_gap) begin
                grid_streams[stream_phase][end_slot]++;
              end
            end
          end
        end
      end

      // Busy covers every result still owed from the clock after the first step
      if (stream_open && pending.size() > 0 && !siso.busy && int'(cycle) > first_cycle && !busy_reported) begin
        busy_reported = 1'b1;
        error($sformatf("busy low with %0d results of a stream owed", pending.size()));
      end
      busy_tail = (pending.size() == 0 && siso.busy) ? busy_tail + 1 : 0;
      if (busy_tail == (stream_ended ? 2 : BUSY_TAIL + 1)) begin
        error($sformatf(
              "busy still high %0d clocks after %s",
              busy_tail - 1,
              stream_ended ? "the last result" : drop_reason
              ));
      end

      if (siso.kill) begin
        drop_pending("a kill");
      end

      // Count ticks: the last step of every group of STEPS, an end step before the last slot of its
      // clock and every clock after the end.
      // A slot without a step while the stream runs is a gap.
      ended_before = stream_ended;
      ticked = 1'b0;
      for (int slot = 0; slot < STEPS; slot++) begin
        if (siso.in_valid[slot] && siso.in_first[slot]) begin
          open_stream(int'(drive_stream[slot]));
          stream_phase = slot;
          ended_before = 1'b0;
          ticked = 1'b0;
        end
        if (stream_open && !stream_ended && !siso.in_valid[slot] && !siso.kill) begin
          stream_gap = 1'b1;
        end
        if (siso.in_valid[slot] && stream_open && !stream_ended) begin
          arrival_cycle.push_back(int'(cycle));
          arrival_slot.push_back(slot);
          stream_taken++;
          if (stream_taken % STEPS == 0 || (siso.in_end[slot] && slot + 1 < STEPS)) begin
            ticked = 1'b1;
          end
          if (siso.in_end[slot]) begin
            stream_ended = 1'b1;
            end_cycle = int'(cycle);
            end_slot = slot;
          end
        end
      end
      if (stream_open && ended_before) begin
        ticked = 1'b1;
      end
      if (ticked) begin
        advance_cycle.push_back(int'(cycle));
      end
    end else begin
      drop_pending("a reset");
      busy_tail = 0;
    end
  end

  // Bus drive
  task automatic drive_idle(bit flush = 1'b0, bit kill = 1'b0);
    siso.in_valid <= '0;
    siso.in_first <= '0;
    siso.in_known_start <= '0;
    siso.in_last <= '0;
    siso.in_end <= '0;
    siso.in_flush <= flush;
    siso.kill <= kill;
    for (int slot = 0; slot < STEPS; slot++) begin
      siso.in_llr_a[slot] <= llr_t'($urandom_range(63));
      siso.in_llr_b[slot] <= llr_t'($urandom_range(63));
      siso.in_tag[slot]   <= tag_t'($urandom);
    end
    @(posedge clk);
  endtask

  // Drive one clock, valid[slot] marking the steps it carries
  task automatic drive_clock(line_t step[STEPS], bit [STEPS-1:0] valid);
    siso.in_flush <= 1'b0;
    siso.kill <= 1'b0;
    for (int slot = 0; slot < STEPS; slot++) begin
      siso.in_valid[slot] <= valid[slot];
      siso.in_first[slot] <= valid[slot] && step[slot].first;
      siso.in_known_start[slot] <= valid[slot] && step[slot].known;
      siso.in_last[slot] <= valid[slot] && step[slot].last;
      siso.in_end[slot] <= valid[slot] && step[slot].stream_end;
      siso.in_llr_a[slot] <= valid[slot] ? llr_t'(step[slot].a) : llr_t'($urandom_range(63));
      siso.in_llr_b[slot] <= valid[slot] ? llr_t'(step[slot].b) : llr_t'($urandom_range(63));
      siso.in_tag[slot] <= valid[slot] ? tag_t'(step[slot].tag) : tag_t'($urandom);
      drive_stream[slot] <= STREAM_W'(step[slot].stream);
    end
    if (STEPS > 1) begin
      if ($countones(valid) == STEPS) begin
        full_clocks++;
      end else begin
        single_clocks++;
      end
    end
    @(posedge clk);
  endtask

  task automatic apply_reset();
    siso.in_valid <= '0;
    siso.kill <= 1'b0;
    rst_n <= 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Wait for the stream's last result and for busy to fall, then look for strays
  task automatic drain();
    int clocks;

    // Give the monitor the edge of the last step before looking at what is owed
    drive_idle();
    clocks = 1;
    while ((pending.size() > 0 || siso.busy) && clocks < DRAIN_LIMIT) begin
      drive_idle();
      clocks++;
    end
    if (pending.size() > 0) begin
      error($sformatf(
            "%0d of %0d results never arrived, next tag %06h",
            pending.size(),
            stream_steps,
            pending[0].tag
            ));
      drop_pending("a failed drain");
    end
    repeat (QUIET_CLOCKS) drive_idle();
  endtask

  // Vector files
  task automatic read_case(string dir);
    int fd;
    int count;
    string op;
    line_t line;
    result_t result;

    lines.delete();
    fd = open_vectors({dir, "/drive.txt"}, count);
    for (int i = 0; i < count; i++) begin
      line = '{default: 0};
      if ($fscanf(fd, "%s", op) != 1) begin
        $display("FAIL: %s/drive.txt ends at line %0d", dir, i);
        $finish;
      end
      line.op = op[0];
      if (op == "S") begin
        int first, known, last, stream_end;
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            line.stream,
            first,
            known,
            last,
            stream_end,
            line.a,
            line.b,
            line.tag
        ));
        line.first = first != 0;
        line.known = known != 0;
        line.last = last != 0;
        line.stream_end = stream_end != 0;
      end else if (op == "B" || op == "F") begin
        void'($fscanf(fd, "%d", line.count));
      end else if (op == "A") begin
        void'($fscanf(fd, "%d", line.slot));
      end else if (op != "D" && op != "K" && op != "R") begin
        $display("FAIL: %s/drive.txt has an unknown line %s", dir, op);
        $finish;
      end
      lines.push_back(line);
    end
    $fclose(fd);

    expected.delete();
    next_expected = 0;
    fd = open_vectors({dir, "/expected.txt"}, count);
    for (int i = 0; i < count; i++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d",
              result.stream,
              result.tag,
              result.hm,
              result.hc1,
              result.hc0,
              result.ext_a,
              result.ext_b
          ) != 7) begin
        $display("FAIL: %s/expected.txt ends at line %0d", dir, i);
        $finish;
      end
      expected.push_back(result);
    end
    $fclose(fd);
  endtask

  // Replay one case under its configuration. A step goes alone into the slot that an A line names,
  // and otherwise shares its clock with the next step unless chance makes it a single step.
  task automatic run_case(string dir);
    int index;
    int alone;

    read_case(dir);
    index = 0;
    alone = -1;
    while (index < lines.size()) begin
      case (lines[index].op)
        "A": alone = lines[index].slot;
        "S": begin
          line_t step[STEPS];
          bit [STEPS-1:0] valid;

          if (!lines[index].first && $urandom_range(99) < idle_percent) begin
            repeat ($urandom_range(3, 1)) drive_idle();
          end
          valid = '0;
          if (STEPS == 1) begin
            step[0]  = lines[index];
            valid[0] = 1'b1;
          end else if (alone < 0 && index + 1 < lines.size() && lines[index+1].op == "S" &&
                       $urandom_range(
                  99
              ) >= single_percent) begin
            step[0] = lines[index];
            step[1] = lines[index+1];
            valid   = '1;
            index++;
          end else begin
            int slot;
            slot = (alone < 0) ? $urandom_range(STEPS - 1) : alone;
            step[slot] = lines[index];
            valid[slot] = 1'b1;
          end
          alone = -1;
          drive_clock(step, valid);
        end
        "B": repeat (lines[index].count) drive_idle();
        "F": repeat (lines[index].count) drive_idle(1'b1);
        "K": drive_idle(1'b0, 1'b1);
        "R": apply_reset();
        "D": drain();
        default: ;
      endcase
      index++;
    end
    drive_idle();
    if (pending.size() > 0) begin
      error($sformatf("case ends with %0d results owed", pending.size()));
    end
  endtask

  initial begin
    int fd;
    int cases;
    string mode;
    string code;
    int scale;
    string trellis_text;
    trellis_t trellis;

    rst_n = 1'b0;
    drive_stream = '0;
    grid_streams = '{default: 0};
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

    out_dir = out_folder();
    seed = plusarg_seed();
    void'($urandom(seed));
    void'($value$plusargs("idle=%d", idle_percent));
    void'($value$plusargs("single=%d", single_percent));
    if (!$value$plusargs("suite=%s", suite)) begin
      $display("FAIL: no +suite=");
      $finish;
    end
    $display("rsc_map_tb: S %0d STEPS %0d suite %s seed %0d idle %0d%% single %0d%%", S, STEPS,
             suite, seed, idle_percent, single_percent);
    make_vectors($sformatf("dv/map/map_vectors.py --suite %s", suite), S, seed, out_dir);

    // Start from the random initial state through one reset
    @(posedge clk);
    apply_reset();

    fd = open_vectors({out_dir, "/cases.txt"}, cases);
    for (int number = 0; number < cases; number++) begin
      if ($fscanf(fd, "%s %s %d %s %s", case_name, mode, scale, trellis_text, code) != 5) begin
        $display("FAIL: cases.txt ends at case %0d", number);
        $finish;
      end
      void'($sscanf(trellis_text, "0x%h", trellis));

      // Change the configuration while the engine is idle
      siso.mode <= (mode == "outer") ? MODE_OUTER : MODE_INNER;
      siso.rule <= rel_rule_e'($urandom_range(1));
      siso.scale <= SCALE_W'(scale);
      siso.trellis <= trellis;
      drive_idle();
      run_case({out_dir, "/", case_name});
      $display(
          "progress: case %0d of %0d %s (%s code %s nu %0d scale %0d), %0d results checked, %0d errors",
          number + 1, cases, case_name, mode, code, trellis.nu, scale, checked, errors);
    end
    $fclose(fd);

    $display(
        "rsc_map_tb: %0d streams, %0d results checked, %0d dropped by a kill, reset or new stream",
        streams, checked, dropped);
    $display("rsc_map_tb: last result %0d to %0d clocks after the end step", drain_min, drain_max);
    if (STEPS > 1) begin
      $display("rsc_map_tb: %0d clocks of %0d steps, %0d clocks of one step", full_clocks, STEPS,
               single_clocks);
    end
    $display(
        "rsc_map_tb: %0d results of streams without gaps checked for %0d clocks in the slot of their step",
        grid_checked, GRID_CLOCKS);
    // Every start and end slot must have had a stream without gaps on the fixed latency
    for (int start = 0; start < STEPS; start++) begin
      for (int last = 0; last < STEPS; last++) begin
        $display("rsc_map_tb: %0d streams without gaps from slot %0d to slot %0d",
                 grid_streams[start][last], start, last);
        if (suite == "steps" && grid_streams[start][last] == 0) begin
          error($sformatf("no stream without gaps from slot %0d to slot %0d", start, last));
        end
      end
    end
    if (checked == 0) begin
      error("no result checked");
    end
    report_cases(cases, errors);
    $finish;
  end

endmodule
