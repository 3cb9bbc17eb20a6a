// Max-log-MAP top-level tests

localparam logic [3:0] MAP_DESC_READ_ID = 4'd0;
localparam longint MAP_CHECK_DELAY = 2;
localparam longint MAP_READ_LATENCY = 12;
localparam int unsigned MAP_COMMIT_PHASES = 8;
localparam int unsigned MAP_WRITE_GAP = 6;
localparam longint unsigned MAP_EVENT_LIMIT = 20_000;
localparam int unsigned MAP_COPY_NEW_K = 3;
localparam longint MAP_SHORT_COMMIT = 60;

// Offsets of a trial job's check cycle from the first cycle of the committed copy, trials alternating direction
localparam int MAP_TRIAL_OFFSETS[8] = '{-1, -1, 0, 0, 1, 1, -2, 2};

// Decode jobs by latched algorithm, and stopped decodes whose half had not completed
int unsigned map_jobs_by_algorithm[4];
int unsigned map_stopped_in_half[4];
int unsigned map_latched[longint unsigned];

// APB and descriptor read events by cycle, for commits timed against a job's check
longint unsigned map_setup_cycle;
longint unsigned map_commit_access[$];
longint unsigned map_tail_access[$];
longint unsigned map_status_setup[$];
bit map_status_busy[$];
longint unsigned map_desc_last[$];

`ifndef RSC_GATE_LEVEL
always @(posedge clk) begin
  if (rst_n && dut.u_decoder.u_ext_mon.job_start) begin
    map_jobs_by_algorithm[int'(dut.u_decoder.u_ext_mon.slot_cfg.algorithm)]++;
    map_latched[longint'(dut.u_decoder.u_ext_mon.out_addr)] = int'(dut.u_decoder.u_ext_mon.slot_cfg.algorithm);
  end

  // A half still open when the job ends was stopped inside it
  if (rst_n && dut.u_decoder.u_ext_mon.job_done &&
      dut.u_decoder.u_ext_mon.done_status inside {ST_ABORTED, ST_PARITY, ST_BUS_ERR} &&
      (dut.u_decoder.u_ext_mon.in_inner || dut.u_decoder.u_ext_mon.in_outer))
    map_stopped_in_half[int'(dut.u_decoder.u_ext_mon.job_cfg.algorithm)]++;
end
`endif

always @(posedge clk) begin
  if (rst_n && apb_psel && !apb_penable) map_setup_cycle = cycle;
  if (rst_n && apb_psel && apb_penable && apb_pready) begin
    if (apb_pwrite && apb_paddr == REG_SLOT_BASE + SLOT_COMMIT) map_commit_access.push_back(cycle);
    if (apb_pwrite && apb_paddr == REG_SQ_TAIL) map_tail_access.push_back(cycle);
    if (!apb_pwrite && apb_paddr == REG_SLOT_BASE + SLOT_STATUS) begin
      map_status_setup.push_back(map_setup_cycle);
      map_status_busy.push_back(apb_prdata[SLOT_ST_BUSY]);
    end
  end
  if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == MAP_DESC_READ_ID)
    map_desc_last.push_back(cycle);
end

// Check the latched algorithm of every decode job when +algorithm= is given
task automatic check_map_jobs();
  int unsigned expected;
  if (algorithm_option() == "") return;
  expected = default_algorithm();
`ifdef RSC_GATE_LEVEL
  fail("the algorithm of each job is read from the extrinsic monitor, which the netlist does not have");
`else
  note($sformatf(
       "decode jobs by algorithm: %0d Hagenauer, %0d Battail, %0d max-log-MAP",
       map_jobs_by_algorithm[0],
       map_jobs_by_algorithm[1],
       map_jobs_by_algorithm[2]
       ));
  foreach (map_jobs_by_algorithm[a])
  if (a != expected && map_jobs_by_algorithm[a] != 0)
    fail($sformatf("%0d decode jobs ran with algorithm %0d, expected %0d alone", map_jobs_by_algorithm[a], a, expected
         ));
  if (map_jobs_by_algorithm[expected] == 0) fail($sformatf("no decode job ran with algorithm %0d", expected));
  if ($test$plusargs("stop_in_half")) begin
    note($sformatf("%0d decode jobs stopped inside a half of algorithm %0d", map_stopped_in_half[expected], expected));
    if (map_stopped_in_half[expected] == 0) fail("no decode job was stopped inside a half");
  end
`endif
endtask

function automatic int unsigned slot_generation_of(logic [31:0] status);
  return int'(status[15:8]);
endfunction

task automatic read_generation(output int unsigned generation);
  logic [31:0] status;
  reg_read(REG_SLOT_BASE + SLOT_STATUS, status);
  generation = slot_generation_of(status);
endtask

// Commit a copy to slot 0 and narrow the cycles from the COMMIT access to the first cycle of the new copy
task automatic bound_commit(slot_t cfg, int unsigned phase, inout longint low, inout longint high);
  int unsigned first_read;
  longint unsigned access;
  write_slot_fields(0, cfg);
  first_read = map_status_setup.size();
  @(posedge clk);
  reg_write(REG_SLOT_BASE + SLOT_COMMIT, 32'h1);
  access = map_commit_access[map_commit_access.size()-1];
  wait_cycles(phase);
  do begin
    logic [31:0] status;
    reg_read(REG_SLOT_BASE + SLOT_STATUS, status);
  end while (map_status_busy[map_status_busy.size()-1] && cycle - access < MAP_EVENT_LIMIT);
  for (int unsigned r = first_read; r < map_status_setup.size(); r++) begin
    longint setup = longint'(map_status_setup[r]) - longint'(access);
    if (map_status_busy[r] && setup + 1 > low) low = setup + 1;
    if (!map_status_busy[r] && setup < high) high = setup;
  end
  wait_commit(0, cfg);
endtask

// Cycles from the COMMIT access to the first cycle of each copy, which a job must take when its check is in that cycle
task automatic measure_commit_end(slot_t copies[4], output longint duration[2]);
  longint low [2] = '{0, 0};
  longint high[2] = '{MAP_EVENT_LIMIT, MAP_EVENT_LIMIT};
  for (int unsigned phase = 0; phase < MAP_COMMIT_PHASES && (low[0] != high[0] || low[1] != high[1]); phase++) begin
    bound_commit(copies[1], phase, low[1], high[1]);
    bound_commit(copies[0], phase, low[0], high[0]);
  end
  foreach (duration[c]) begin
    note($sformatf("commit of copy %0d: new copy from %0d to %0d cycles after the COMMIT access", c, low[c], high[c]));
    if (low[c] != high[c]) fail($sformatf("commit of copy %0d: the first cycle of the new copy is not exact", c));
    duration[c] = high[c];
  end
endtask

// Results of the trial frame decoded with the other copy
task automatic read_other(int unsigned line, output int unsigned status, output int unsigned iters,
                          output int unsigned corrected);
  int fd = $fopen(case_path($sformatf("other%0d.txt", line)), "r");
  status = 0;
  iters = 0;
  corrected = 0;
  if (fd == 0 || $fscanf(fd, "%d %d %d", status, iters, corrected) != 3)
    fail($sformatf("cannot read other%0d.txt", line));
  if (fd != 0) $fclose(fd);
endtask

// Issue a write when its access cycle can be the target, from the latency of the previous write
task automatic write_at(logic [11:0] address, logic [31:0] value, longint target, longint latency);
  do begin
    @(posedge clk);
  end while (longint'(cycle) + latency < target);
  if (longint'(cycle) + latency > target)
    fail($sformatf("write to 0x%03h due at cycle %0d, too late", address, target));
  reg_write(address, value);
endtask

// One trial: commit the other copy so that the job's check falls offset cycles after the copy's first cycle
task automatic alg_trial(int unsigned line, slot_t copies[4], int unsigned from, int unsigned to, int offset,
                         longint duration, longint fetch);
  int unsigned serial = jobs.size();
  int unsigned tails = map_tail_access.size();
  int unsigned commits = map_commit_access.size();
  int unsigned beats = map_desc_last.size();
  longint delta = duration + longint'(offset) - fetch - MAP_CHECK_DELAY;
  longint start;
  longint latency;
  longint check;
  longint first_new;
  int unsigned status;
  int unsigned iters;
  int unsigned corrected;
  bit take_new;
  int unsigned expected_copy;
  string name;
  job_t job;

  write_slot_fields(0, copies[to]);
  job = new_job(OP_DECODE, 0, case_jobs[line].max_iter, 2'(case_jobs[line].stop));
  job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
  post(job, 1'b0);

  // Write COMMIT and SQ_TAIL delta cycles apart, in either order
  @(posedge clk);
  start = longint'(cycle);
  if (delta >= MAP_WRITE_GAP) begin
    reg_write(REG_SLOT_BASE + SLOT_COMMIT, 32'h1);
    latency = longint'(map_commit_access[commits]) - start;
    write_at(REG_SQ_TAIL, 32'(sq_tail), longint'(map_commit_access[commits]) + delta, latency);
  end else if (delta <= -longint'(MAP_WRITE_GAP)) begin
    ring_tail();
    latency = longint'(map_tail_access[tails]) - start;
    write_at(REG_SLOT_BASE + SLOT_COMMIT, 32'h1, longint'(map_tail_access[tails]) - delta, latency);
  end else begin
    fail($sformatf("trial %0d: the writes would be %0d cycles apart", line, delta));
    ring_tail();
    reg_write(REG_SLOT_BASE + SLOT_COMMIT, 32'h1);
  end

  // The copy of the check cycle decides the expected decode
  while (map_desc_last.size() <= beats && cycle - longint'(start) < MAP_EVENT_LIMIT) @(posedge clk);
  if (map_desc_last.size() <= beats) begin
    fail($sformatf("trial %0d: no descriptor read", line));
    return;
  end
  check = longint'(map_desc_last[beats]) + MAP_CHECK_DELAY;
  first_new = longint'(map_commit_access[commits]) + duration;
  take_new = check >= first_new;
  expected_copy = take_new ? to : from;
  name = take_new ? $sformatf("%0d_other", line) : $sformatf("%0d", line);
  note($sformatf(
       "trial %0d: check cycle %0d, first cycle of copy %0d at %0d (offset %0d, planned %0d), expect copy %0d",
       line,
       check,
       to,
       first_new,
       check - first_new,
       offset,
       expected_copy
       ));
  if (take_new) begin
    read_other(line, status, iters, corrected);
  end else begin
    status = case_jobs[line].status;
    iters = case_jobs[line].iters;
    corrected = case_jobs[line].corrected;
  end
  jobs[serial].status_mask = 8'(1) << status;
  jobs[serial].check_iters = 1'b1;
  jobs[serial].iters = iters;
  jobs[serial].check_corrected = 1'b1;
  jobs[serial].corrected = corrected;
  jobs[serial].check_data = 1'b1;
  read_words({"job", name, ".hex"}, jobs[serial].data);
`ifndef RSC_GATE_LEVEL
  dut.u_decoder.u_ext_mon.expect_trace(job.out_addr, case_path({"trace", name}));
`endif
  reap(1);
  wait_commit(0, copies[to]);
  if (!map_latched.exists(job.out_addr)) fail($sformatf("trial %0d: the decoder never started the job", line));
  else if (map_latched[job.out_addr] != copies[expected_copy].algorithm)
    fail($sformatf(
         "trial %0d: the job latched algorithm %0d, copy %0d has %0d",
         line,
         map_latched[job.out_addr],
         expected_copy,
         copies[expected_copy].algorithm
         ));
endtask

// Waiting frames decoded with the ALGORITHM committed before each job, then commits around the check, then a new K
task automatic test_map_alg_switch();
  slot_t copies[4];
  longint duration[2];
  longint fetch = -1;
  int unsigned generation;
  int unsigned seen_generation;
  int unsigned preamble;
  int unsigned line = 0;
  int unsigned trial = 0;
  job_t job;
  bit ok;

  case_bring_up("alg_switch", 1, ok);
  if (!ok) return;
  foreach (copies[c]) copies[c] = phase_slot(c);
  setup_rings(5, 5);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  setup_case_rx(0);
  fast_memory();
  mem.read_latency = 32'(MAP_READ_LATENCY);
  read_generation(generation);
  measure_commit_end(copies, duration);
  read_generation(seen_generation);
  if (seen_generation != generation)
    fail($sformatf("generation %0d after commits of ALGORITHM alone, was %0d", seen_generation, generation));

  // Keep the two writes of a trial apart: a short commit gets a long descriptor read
  if (duration[0] < MAP_SHORT_COMMIT || duration[1] < MAP_SHORT_COMMIT)
    mem.read_latency = 32'(MAP_READ_LATENCY + MAP_SHORT_COMMIT);

  // Preamble frames decoded, then the whole stream queued, the store holding two frames
  enable(1'b1, 1'b1);
  read_symbols("chan_a.hex", stream_symbols);
  stream_pushed = 0;
  preamble = case_get("preamble");
  stream_preamble(0);
  push_stream(stream_symbols.size());

  // Commit each job's copy while frames wait, and measure the cycles from SQ_TAIL to the descriptor's last beat
  for (; line < case_get("first_trial"); line++) begin
    int unsigned tails = map_tail_access.size();
    int unsigned beats = map_desc_last.size();
    wait_frames(preamble + line + 2, "frames waiting before the commit");
    program_slot(0, copies[case_jobs[line].slot]);
    read_generation(seen_generation);
    if (seen_generation != generation)
      fail($sformatf("generation %0d after a commit of ALGORITHM alone, was %0d", seen_generation, generation));
    job = case_decode_job(line, 0);
    post(job);
    reap(1);
    if (!map_latched.exists(job.out_addr) || map_latched[job.out_addr] != copies[case_jobs[line].slot].algorithm)
      fail($sformatf(
           "job %0d did not latch the committed algorithm %0d", job.index, copies[case_jobs[line].slot].algorithm));
    if (map_tail_access.size() > tails && map_desc_last.size() > beats) begin
      longint measured = longint'(map_desc_last[beats]) - longint'(map_tail_access[tails]);
      note($sformatf("descriptor's last beat %0d cycles after the SQ_TAIL access", measured));
      if (fetch >= 0 && measured != fetch) fail($sformatf("fetch took %0d cycles, earlier %0d", measured, fetch));
      fetch = measured;
    end
  end
  if (fetch < 0) begin
    fail("no fetch measured before the trials");
    return;
  end

  // Commits of the other copy around each trial job's check
  for (; line < case_jobs.size() && case_jobs[line].opcode == 32'(OP_DECODE); line++) begin
    int unsigned from = case_jobs[line].slot;
    int unsigned to = 1 - from;
    if (trial >= $size(MAP_TRIAL_OFFSETS)) break;
    wait_frames(preamble + line + 2, "frames waiting before the trial");
    alg_trial(line, copies, from, to, MAP_TRIAL_OFFSETS[trial], duration[to], fetch);
    trial++;
  end
  if (trial != $size(MAP_TRIAL_OFFSETS))
    fail($sformatf("%0d trials run, expected %0d", trial, $size(MAP_TRIAL_OFFSETS)));

  // A new K starts a generation, so both waiting frames give DESC_ERR
  wait_frames(preamble + line + 2, "frames waiting before the commit of a new K");
  program_slot(0, copies[MAP_COPY_NEW_K]);
  read_generation(seen_generation);
  if (seen_generation != (generation + 1) % 256)
    fail($sformatf("generation %0d after a commit of a new K, expected %0d", seen_generation, (generation + 1) % 256));
  for (int i = 0; i < 2; i++) begin
    int unsigned serial = jobs.size();
    job = new_job(OP_DECODE, 0, 4, 2'b00);
    expect_status(job, ST_DESC_ERR);
    post(job);
    reap(1);
    expect_error(ERR_SRC_DESC, DESC_CODE_FRAME, jobs[serial].index, SQ_BASE + 64'(32 * jobs[serial].index));
  end
  enable(1'b1, 1'b0);
endtask
