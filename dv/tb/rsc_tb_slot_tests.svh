// Slot sequences, commits around the job check and aborts in the job start

localparam int unsigned CASE_JOB_FIELDS = 7;
localparam int unsigned QUEUE_WAIT = 300;
localparam int unsigned STALL_LIMIT = 1000;
localparam int unsigned SWITCH_MIN = 240;
localparam int unsigned DERIVE_LATENCY = 12;
localparam int SWEEP_FIRST = 0;
localparam int SWEEP_LAST = 30;
localparam int DECODE_SWEEP_BEFORE = 5;
localparam int unsigned ENCODE_K = 128;
localparam int unsigned ABORT_LATENCY = 8;
localparam int unsigned ABORT_FINE_DELAYS = 28;
localparam int unsigned ABORT_ENCODE_BITS = 200;
localparam int unsigned START_WINDOW = 3;

typedef struct {
  int unsigned opcode;
  int unsigned slot;
  int unsigned max_iter;
  int unsigned stop;
  int unsigned status;
  int unsigned iters;
  int unsigned corrected;
} case_job_t;

case_job_t case_jobs[$];
logic [6:0] stream_symbols[$];
int unsigned stream_pushed;
int unsigned stream_first;
int unsigned stream_frames;
longint unsigned fetch_delay;

// Case files of dv/tb/rsc_tb_slots.py
task automatic read_case_jobs();
  int fd;
  int field[CASE_JOB_FIELDS];
  case_job_t entry;
  case_jobs.delete();
  fd = $fopen(case_path("jobs.txt"), "r");
  if (fd == 0) begin
    fail("cannot open jobs.txt");
    return;
  end
  forever begin
    int got = 0;
    for (int i = 0; i < int'(CASE_JOB_FIELDS); i++) got += $fscanf(fd, "%d", field[i]);
    if (got != int'(CASE_JOB_FIELDS)) break;
    entry.opcode = field[0];
    entry.slot = field[1];
    entry.max_iter = field[2];
    entry.stop = field[3];
    entry.status = field[4];
    entry.iters = field[5];
    entry.corrected = field[6];
    case_jobs.push_back(entry);
  end
  $fclose(fd);
  if (case_jobs.size() != case_get("jobs")) fail($sformatf("jobs.txt has %0d lines, expected %0d", case_jobs.size(),
                                                           case_get("jobs")));
endtask

task automatic case_bring_up(string name, int unsigned slot_count, output bit ok);
  ok = 1'b0;
  run_script($sformatf("python3 dv/tb/rsc_tb_slots.py %s %s %0d %s", name, build_name(), seed, out_dir));
  if (errors != 0) return;
  if (!read_case("case.txt", 1'b1)) begin
    fail("no case.txt from the vector script");
    return;
  end
  read_case_jobs();
  read_hex_rows("outer.hex", outer_rows);
  read_hex_rows("inner.hex", inner_rows);
  load_tables(outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"));
  for (int unsigned s = 0; s < slot_count; s++) begin
    if (!case_values.exists($sformatf("slot%0d_k", s))) continue;
    program_slot(s, phase_slot(s));
    if (slot_n(s) != case_get($sformatf("slot%0d_n", s)))
      fail($sformatf("slot %0d: N %0d here, %0d in the model", s, slot_n(s), case_get($sformatf("slot%0d_n", s))));
  end
  ok = 1'b1;
endtask

// DECODE job with the model's results of one line of the case
function automatic job_t case_decode_job(int unsigned line, int unsigned slot, bit with_trace = 1'b1);
  job_t job = new_job(OP_DECODE, slot, case_jobs[line].max_iter, 2'(case_jobs[line].stop));
  job.status_mask = 8'(1) << case_jobs[line].status;
  job.check_iters = 1'b1;
  job.iters = case_jobs[line].iters;
  job.check_corrected = 1'b1;
  job.corrected = case_jobs[line].corrected;
  job.check_data = 1'b1;
  read_words($sformatf("job%0d.hex", line), job.data);
  job.check_sync = 1'b1;
  job.sync_valid = 1'b1;
  job.sync_offset = 0;
  job.inverted = 1'b0;
  job.flywheel = 1'b0;
`ifndef RSC_GATE_LEVEL
  if (with_trace) dut.u_decoder.u_ext_mon.expect_trace(job.out_addr, case_path($sformatf("trace%0d", line)));
`endif
  return job;
endfunction

// Receive path on channel A alone
task automatic setup_case_rx(int unsigned slot);
  reg_write(REG_RX_CHAN, 32'(case_get("enable_a")) | (32'(case_get("enable_b")) << 1) | (32'd8 << 8) | (32'd8 << 12));
  reg_write(REG_RX_SLOT, 32'(slot));
  reg_write(REG_MARKER_LO, 32'(case_get("marker_lo")));
  reg_write(REG_MARKER_HI, 32'(case_get("marker_hi")));
  reg_write(REG_SYNC_THRESH, 32'(case_get("acquire")) | (32'(case_get("track")) << 16));
  reg_write(REG_FLYWHEEL, 32'(case_get("misses")));
endtask

function automatic void push_stream(int unsigned upto);
  while (stream_pushed < upto && stream_pushed < stream_symbols.size()) begin
    src_a.queue.push_back(stream_symbols[stream_pushed]);
    stream_pushed++;
  end
endfunction

// Stream position inside a frame after its own marker has been decided and the frame before it queued, and well
// before the next marker is decided. The marker decision trails the input by about 170 symbols and the queueing of
// the previous frame by about 190, so short frames stop past their middle.
function automatic int unsigned switch_point(int unsigned frame);
  int unsigned length = case_get("frame_len");
  int unsigned middle = MARKER_LEN + (length - MARKER_LEN) / 2;
  return frame * length + ((middle > SWITCH_MIN) ? middle : SWITCH_MIN);
endfunction

// Queue the stream up to a position and wait until it has been taken. When the preamble is counted the wait also
// ends once the input has stood still, because two captured preamble frames fill both buffers.
task automatic stream_to(int unsigned upto, bit until_stall = 1'b0);
  int unsigned stalled = 0;
  int unsigned last_sent = src_a.sent;
  push_stream(upto);
  while (src_a.pending() != 0 && !(until_stall && stalled >= STALL_LIMIT)) begin
    @(posedge clk);
    stalled   = (src_a.sent == last_sent) ? stalled + 1 : 0;
    last_sent = src_a.sent;
  end
  wait_cycles(QUEUE_WAIT);
endtask

// Preamble up to the first job frame's switch point, one decode per preamble frame captured, then the rest
task automatic stream_preamble(int unsigned slot);
  int unsigned first = case_get("preamble");
  stream_to(switch_point(first), 1'b1);
  decode_preamble(slot);
  stream_to(switch_point(first));
  note($sformatf("stream: %0d symbols taken, first job frame under way", src_a.sent));
endtask

// Change the receive slot while the stream stands between two marker decisions
task automatic switch_rx_slot(int unsigned slot);
  enable(1'b1, 1'b0);
  reg_write(REG_RX_SLOT, 32'(slot));
  enable(1'b1, 1'b1);
endtask

// One decode per preamble frame captured, checked by the extrinsic monitor alone
task automatic decode_preamble(int unsigned slot);
  logic [31:0] captured;
  job_t job;
  reg_read(REG_STAT_FRAMES, captured);
  note($sformatf("%0d preamble frames captured", captured));
  for (int unsigned i = 0; i < captured; i++) begin
    job = new_job(OP_DECODE, slot, 1, 2'b00);
    job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
    job.check_iters = 1'b1;
    job.iters = 1;
    post(job);
  end
  if (captured != 0) reap(captured);
endtask

// Frames after the first job frame, each behind a change of the receive slot to that frame's slot
task automatic stream_with_switches();
  for (int unsigned f = stream_first; f < stream_frames; f++) begin
    note($sformatf("stream: frame %0d on receive slot %0d", f, case_get($sformatf("frame%0d_slot", f))));
    switch_rx_slot(case_get($sformatf("frame%0d_slot", f)));
    stream_to((f == stream_frames - 1) ? stream_symbols.size() : switch_point(f));
  end
  note("stream: every frame sent");
endtask

// DECODE and ENCODE jobs of a case posted back to back, DECODE frames on their own receive slots
task automatic slot_sequence(string name);
  int unsigned preamble;
  int unsigned frames_before;
  int unsigned encode_lines[$];
  bit expected[$];
  logic [63:0] words[$];
  job_t job;
  bit ok;

  case_bring_up(name, NUM_SLOTS, ok);
  if (!ok) return;
  setup_rings(5, 5);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  setup_case_rx(case_get("frame0_slot"));
  enable(1'b1, 1'b1);

  // Preamble and the first job frame up to its switch point
  read_symbols("chan_a.hex", stream_symbols);
  stream_pushed = 0;
  preamble = case_get("preamble");
  stream_preamble(case_get("frame0_slot"));

  // Post every job at once
  frames_before = sink.frames();
  foreach (case_jobs[i]) begin
    if (case_jobs[i].opcode == 32'(OP_DECODE)) begin
      job = case_decode_job(i, case_jobs[i].slot);
    end else begin
      job = new_job(OP_ENCODE, case_jobs[i].slot, 1, 2'b00);
      expect_status(job, ST_OK);
      read_words($sformatf("source%0d.hex", i), words);
      foreach (words[w]) mem.poke(job.in_addr + 64'(8 * w), words[w]);
      encode_lines.push_back(i);
    end
    post(job, 1'b0);
  end
  ring_tail();

  // Send the job frames while the jobs run
  stream_first  = preamble + 1;
  stream_frames = case_get("frames");
  fork
    stream_with_switches();
  join_none
  reap(case_jobs.size());

  // Compare the modulator frames in job order
  foreach (encode_lines[e]) begin
    read_frame_bits($sformatf("frame%0d.txt", encode_lines[e]), expected);
    check_frame(frames_before + e, expected, 1'b0, $sformatf(
                "case job %0d, ENCODE on slot %0d", encode_lines[e], case_jobs[encode_lines[e]].slot));
  end
endtask

task automatic test_slot_case();
  string name;
  if (!$value$plusargs("slot_case=%s", name)) fail("no +slot_case= given");
  else slot_sequence(name);
endtask

// Commits timed against a descriptor fetch
task automatic write_slot_fields(int unsigned slot, slot_t cfg);
  logic [11:0] base = REG_SLOT_BASE + REG_SLOT_STRIDE * 12'(slot);
  reg_write(base + SLOT_K, 32'(cfg.k));
  reg_write(base + SLOT_PUNCT, 32'(cfg.period) | (32'(cfg.mask) << 16));
  reg_write(base + SLOT_QPP_F1, 32'(cfg.f1));
  reg_write(base + SLOT_QPP_F2, 32'(cfg.f2));
  reg_write(base + SLOT_CRC, 32'(cfg.crc_len));
  reg_write(base + SLOT_POLY, cfg.crc_poly);
  reg_write(base + SLOT_OPTIONS, 32'(cfg.scale) | (32'(cfg.algorithm) << 8));
endtask

task automatic wait_commit(int unsigned slot, slot_t cfg);
  logic [11:0] base = REG_SLOT_BASE + REG_SLOT_STRIDE * 12'(slot);
  logic [31:0] status;
  reg_poll(base + SLOT_STATUS, 32'h8, 32'h0, 25_000, $sformatf("slot %0d commit", slot));
  reg_read(base + SLOT_STATUS, status);
  if (!status[SLOT_ST_COMMITTED] || !status[SLOT_ST_VALID])
    fail($sformatf("slot %0d status 0x%08h after its commit", slot, status));
  slots[slot] = cfg;
endtask

task automatic wait_until(longint target);
  if (longint'(cycle) > target) fail($sformatf("timed write due at cycle %0d, already at %0d", target, cycle));
  while (longint'(cycle) < target) @(posedge clk);
endtask

// Commit a slot and count the cycles from the COMMIT write to the first status read with BUSY clear
task automatic measure_commit(int unsigned slot, slot_t cfg, output longint unsigned duration);
  logic [11:0] base = REG_SLOT_BASE + REG_SLOT_STRIDE * 12'(slot);
  logic [31:0] status;
  longint unsigned start;
  longint unsigned sampled;
  write_slot_fields(slot, cfg);
  @(posedge clk);
  start = cycle;
  reg_write(base + SLOT_COMMIT, 32'h1);
  do begin
    sampled = cycle;
    reg_read(base + SLOT_STATUS, status);
  end while (status[SLOT_ST_BUSY] && cycle - start < 25_000);
  duration = sampled - start;
  slots[slot] = cfg;
  note($sformatf("slot %0d commit to K %0d, CRC %0d: BUSY clear %0d cycles after the COMMIT write", slot, cfg.k,
                 cfg.crc_len, duration));
endtask

// Start a commit and ring SQ_TAIL so that the commit is due to end lead cycles after the descriptor fetch
task automatic commit_around_fetch(int unsigned slot, longint unsigned duration, int lead);
  logic [11:0] base = REG_SLOT_BASE + REG_SLOT_STRIDE * 12'(slot);
  longint offset = longint'(fetch_delay) + longint'(lead) - longint'(duration);
  longint start;
  @(posedge clk);
  start = longint'(cycle);
  if (offset <= -3) begin
    reg_write(base + SLOT_COMMIT, 32'h1);
    wait_until(start - offset);
    ring_tail();
  end else begin
    ring_tail();
    wait_until(start + ((offset >= 3) ? offset : 3));
    reg_write(base + SLOT_COMMIT, 32'h1);
  end
endtask

function automatic bit frame_matches(int unsigned index, bit expected[$]);
  if (index >= sink.frames() || sink.frame_error[index] || sink.frame_length(index) != expected.size()) return 1'b0;
  foreach (expected[i]) if (sink.frame_bit(index, i) != expected[i]) return 1'b0;
  return 1'b1;
endfunction

// Outcomes by lead may change once, from the new copy at short leads to the old copy at long ones
function automatic int old_copy_from(int leads[$], bit old_copy[$], string what);
  string pattern = "";
  int first_old = SWEEP_LAST + 1000;
  foreach (leads[i]) begin
    pattern = {pattern, old_copy[i] ? "o" : "n"};
    if (old_copy[i] && first_old > leads[i]) first_old = leads[i];
    if (!old_copy[i] && leads[i] > first_old)
      fail($sformatf("%s: new copy at lead %0d after the old copy at lead %0d", what, leads[i], first_old));
  end
  note($sformatf("%s: leads %0d to %0d give %s (n new copy, o old copy)", what, leads[0], leads[leads.size()-1],
                 pattern));
  if (first_old > leads[leads.size()-1]) fail($sformatf("%s: no lead gave the old copy", what));
  else if (first_old == leads[0]) fail($sformatf("%s: no lead gave the new copy", what));
  else note($sformatf("%s: the old copy from lead %0d on", what, first_old));
  return first_old;
endfunction

// ENCODE source whose data bits above the shorter of two data lengths are zero, so both copies read it alike
function automatic void shared_source(ref job_t job, input int unsigned bits, output logic [63:0] words[$]);
  fill_source(job, words);
  foreach (words[i]) begin
    for (int unsigned b = 0; b < 64; b++) if (64 * i + b >= bits) words[i][b] = 1'b0;
    mem.poke(job.in_addr + 64'(8 * i), words[i]);
  end
endfunction

// Commits of another slot and of the job's own slot around the descriptor check, ENCODE and DECODE
task automatic test_commit_during_derive();
  slot_t rx_copy[2];
  slot_t enc_copy[2];
  slot_t other_copy[2];
  longint unsigned rx_time[2];
  longint unsigned enc_time[2];
  longint unsigned other_time[2];
  logic [63:0] marker;
  logic [63:0] words[$];
  bit frame_cur[$];
  bit frame_next[$];
  int leads[$];
  bit old_copy[$];
  int decode_leads[$];
  bit decode_old[$];
  int unsigned enc_cur = 0;
  int unsigned other_cur = 0;
  int unsigned rx_cur = 0;
  int unsigned serial;
  int unsigned frames_before;
  int unsigned trials;
  int first_old;
  int lead;
  job_t job;
  bit ok;

  case_bring_up("derive", 1, ok);
  if (!ok) return;
  rx_copy[0] = phase_slot(0);
  rx_copy[1] = phase_slot(1);
  enc_copy[0] = make_slot(ENCODE_K, 1, 16'h3, 1);
  enc_copy[1] = make_slot(ENCODE_K, 1, 16'h3, 3);
  other_copy[0] = make_slot(64, 1, 16'h3, 2);
  other_copy[1] = make_slot(96, 1, 16'h3, 0);
  program_slot(1, enc_copy[0]);
  program_slot(2, other_copy[0]);
  setup_rings(4, 4);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  setup_case_rx(0);
  marker = {32'(case_get("marker_hi")), 32'(case_get("marker_lo"))};
  enable(1'b1, 1'b0);
  fast_memory();
  mem.read_latency = DERIVE_LATENCY;

  // Commit times of every change the trials make, each slot ending on its first copy
  measure_commit(0, rx_copy[1], rx_time[0]);
  measure_commit(0, rx_copy[0], rx_time[1]);
  measure_commit(1, enc_copy[1], enc_time[0]);
  measure_commit(1, enc_copy[0], enc_time[1]);
  measure_commit(2, other_copy[1], other_time[0]);
  measure_commit(2, other_copy[0], other_time[1]);

  // Cycles from the SQ_TAIL write to the descriptor fetch, on an idle block
  serial = jobs.size();
  frames_before = sink.frames();
  job = new_job(OP_ENCODE, 1, 1, 2'b00);
  expect_status(job, ST_OK);
  fill_source(job, words);
  post(job, 1'b0);
  @(posedge clk);
  fetch_delay = cycle;
  ring_tail();
  wait_fetch(serial);
  fetch_delay = jobs[serial].fetch_cycle - fetch_delay;
  note($sformatf("descriptor fetched %0d cycles after the SQ_TAIL write, read latency %0d", fetch_delay,
                 DERIVE_LATENCY));
  reap(1);
  encode_frame(slots[1], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), marker, frame_cur);
  check_frame(frames_before, frame_cur, 1'b0, "ENCODE before the trials");

  // ENCODE trials: another slot's commit, then the own slot's commit, ending lead cycles after the fetch
  for (lead = SWEEP_FIRST; lead <= SWEEP_LAST; lead++) begin
    int unsigned enc_next = 1 - enc_cur;
    int unsigned other_next = 1 - other_cur;
    note($sformatf("ENCODE trial at lead %0d: slot 1 from CRC %0d to CRC %0d", lead, enc_copy[enc_cur].crc_len,
                   enc_copy[enc_next].crc_len));

    // Commit of slot 2 in the first clocks of a job on slot 1
    write_slot_fields(2, other_copy[other_next]);
    serial = jobs.size();
    frames_before = sink.frames();
    job = new_job(OP_ENCODE, 1, 1, 2'b00);
    expect_status(job, ST_OK);
    fill_source(job, words);
    post(job, 1'b0);
    commit_around_fetch(2, other_time[other_cur], lead);
    reap(1);
    wait_commit(2, other_copy[other_next]);
    other_cur = other_next;
    encode_frame(slots[1], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), marker,
                 frame_cur);
    check_frame(frames_before, frame_cur, 1'b0, $sformatf("slot 2 committed at lead %0d", lead));

    // Commit of slot 1 itself: the job uses exactly one of the two copies
    write_slot_fields(1, enc_copy[enc_next]);
    serial = jobs.size();
    frames_before = sink.frames();
    job = new_job(OP_ENCODE, 1, 1, 2'b00);
    expect_status(job, ST_OK);
    shared_source(job, ENCODE_K - 32, words);
    post(job, 1'b0);
    commit_around_fetch(1, enc_time[enc_cur], lead);
    reap(1);
    wait_commit(1, enc_copy[enc_next]);
    encode_frame(enc_copy[enc_cur], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), marker,
                 frame_cur);
    encode_frame(enc_copy[enc_next], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"),
                 marker, frame_next);
    leads.push_back(lead);
    if (frame_matches(frames_before, frame_cur)) begin
      old_copy.push_back(1'b1);
      note($sformatf("slot 1 committed at lead %0d: the frame carries the old copy's CRC", lead));
    end else if (frame_matches(frames_before, frame_next)) begin
      old_copy.push_back(1'b0);
      note($sformatf("slot 1 committed at lead %0d: the frame carries the new copy's CRC", lead));
    end else begin
      old_copy.push_back(1'b0);
      check_frame(frames_before, frame_next, 1'b0, $sformatf("slot 1 committed at lead %0d, against the new copy", lead
                  ));
      fail($sformatf("slot 1 committed at lead %0d: the frame matches neither copy", lead));
    end
    enc_cur = enc_next;

    // The next job runs on the new copy
    frames_before = sink.frames();
    job = new_job(OP_ENCODE, 1, 1, 2'b00);
    expect_status(job, ST_OK);
    fill_source(job, words);
    post(job);
    reap(1);
    encode_frame(slots[1], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), marker,
                 frame_cur);
    check_frame(frames_before, frame_cur, 1'b0, $sformatf("ENCODE right after the commit at lead %0d", lead));
  end
  first_old = old_copy_from(leads, old_copy, "ENCODE on a committing slot");

  // DECODE trials on the receive slot, centred on the lead where the ENCODE trials changed copy
  if (first_old > SWEEP_LAST) first_old = SWEEP_LAST / 2;
  enable(1'b1, 1'b1);
  read_symbols("chan_a.hex", stream_symbols);
  stream_pushed = 0;
  stream_preamble(0);
  stream_to(switch_point(case_get("preamble") + 1));
  trials = (case_get("jobs") - 1) / 3;
  for (int unsigned t = 0; t < trials; t++) begin
    int unsigned rx_next = 1 - rx_cur;
    int unsigned other_next = 1 - other_cur;
    int unsigned frame_a = case_get("preamble") + 3 * t;
    lead = first_old - DECODE_SWEEP_BEFORE + int'(t);
    note($sformatf("DECODE trial %0d at lead %0d: slot 0 from CRC %0d to CRC %0d", t, lead, rx_copy[rx_cur].crc_len,
                   rx_copy[rx_next].crc_len));

    // Frame A was captured under the old generation: DESC_ERR with the new copy, else the model's decode
    write_slot_fields(0, rx_copy[rx_next]);
    serial = jobs.size();
    job = case_decode_job(3 * t, 0, 1'b0);
    allow_status(job, ST_DESC_ERR);
    job.check_iters = 1'b0;
    job.check_corrected = 1'b0;
    job.check_sync = 1'b0;
    post(job, 1'b0);
    commit_around_fetch(0, rx_time[rx_cur], lead);
    reap(1);
    wait_commit(0, rx_copy[rx_next]);
    rx_cur = rx_next;
    decode_leads.push_back(lead);
    if (jobs[serial].status == ST_DESC_ERR) begin
      decode_old.push_back(1'b0);
      note($sformatf("slot 0 committed at lead %0d: DESC_ERR, the job took the new copy", lead));
      expect_error(ERR_SRC_DESC, DESC_CODE_FRAME, jobs[serial].index, SQ_BASE + 64'(32 * jobs[serial].index));
    end else begin
      decode_old.push_back(1'b1);
      note($sformatf("slot 0 committed at lead %0d: decoded with the old copy", lead));
      if (jobs[serial].iters_used != case_jobs[3*t].iters || jobs[serial].corrected_bits != case_jobs[3*t].corrected)
        fail($sformatf("job %0d: iters_used %0d and corrected_bits %0d, the model's %0d and %0d", jobs[serial].index,
                       jobs[serial].iters_used, jobs[serial].corrected_bits, case_jobs[3*t].iters,
                       case_jobs[3*t].corrected));
    end

    // Frame B had its marker decided before the commit
    serial = jobs.size();
    job = new_job(OP_DECODE, 0, 2, 2'b00);
    expect_status(job, ST_DESC_ERR);
    post(job);
    push_stream(switch_point(frame_a + 3));
    reap(1);
    expect_error(ERR_SRC_DESC, DESC_CODE_FRAME, jobs[serial].index, SQ_BASE + 64'(32 * jobs[serial].index));
    src_a.wait_empty();
    wait_cycles(QUEUE_WAIT);

    // Frame C came after the commit and decodes with the new copy, while slot 2 commits in the job's first clocks
    write_slot_fields(2, other_copy[other_next]);
    job = case_decode_job(3 * t + 2, 0);
    post(job, 1'b0);
    commit_around_fetch(2, other_time[other_cur], lead);
    reap(1);
    wait_commit(2, other_copy[other_next]);
    other_cur = other_next;

    // Queue the next trial's frame A
    stream_to((t == trials - 1) ? stream_symbols.size() : switch_point(frame_a + 4));
  end
  void'(old_copy_from(decode_leads, decode_old, "DECODE on a committing slot"));
endtask

// Aborts from the descriptor fetch to the first clocks of the decoder or the encoder
task automatic test_abort_during_start();
  int unsigned delays[$];
  int unsigned line = 0;
  int unsigned serial;
  int unsigned frames_before;
  logic [63:0] words[$];
  logic [63:0] model_words[$];
  bit frame[$];
  longint unsigned abort_cycle;
  int unsigned starts;
  bit started;
  bit boundary;
  bit left;
  job_t job;
  bit ok;

  case_bring_up("abort", 1, ok);
  if (!ok) return;
  program_slot(1, make_slot(ENCODE_K, 1, 16'h3, 3));
  setup_rings(4, 4);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  setup_case_rx(0);
  enable(1'b1, 1'b1);
  fast_memory();
  mem.read_latency = ABORT_LATENCY;
  for (int unsigned d = 1; d <= ABORT_FINE_DELAYS; d++) delays.push_back(d);
  delays.push_back(32);
  delays.push_back(38);
  delays.push_back(46);

  // The store holds two frames, the source keeps the rest until a buffer is free
  read_symbols("chan_a.hex", stream_symbols);
  stream_pushed = 0;
  stream_preamble(0);
  push_stream(stream_symbols.size());

  foreach (delays[i]) begin
    string what = $sformatf("DECODE aborted %0d cycles after its fetch", delays[i]);
    if (line + 2 >= case_jobs.size()) begin
      fail($sformatf("%s: too few model frames left", what));
      break;
    end
    note(what);
    serial = jobs.size();
    job = new_job(OP_DECODE, 0, 8, 2'b00);
    expect_status(job, ST_ABORTED);
    job.check_iters = 1'b1;
    job.iters = 0;
    post(job, 1'b0);
    job = new_job(OP_DECODE, 0, 2, 2'b01);
    job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
    post(job, 1'b0);
    starts = 0;
`ifndef RSC_GATE_LEVEL
    starts = dut.u_decoder.u_ext_mon.serial;
`endif
    ring_tail();
    wait_fetch(serial);
    wait_until(longint'(jobs[serial].fetch_cycle) + longint'(delays[i]));
    abort_cycle = cycle;
    abort_job(jobs[serial].index);

    // A decoder start seen by the monitor up to a few cycles after the abort is applied counts as started, since the
    // start pulse and the abort can meet in one clock
    started = 1'b0;
    boundary = 1'b0;
`ifndef RSC_GATE_LEVEL
    started = dut.u_decoder.u_ext_mon.serial != starts;
    wait_cycles(START_WINDOW);
    boundary = !started && dut.u_decoder.u_ext_mon.serial != starts;
    started = started || boundary;
    if (!started && line < case_jobs.size())
      dut.u_decoder.u_ext_mon.expect_trace(jobs[serial+1].out_addr, case_path($sformatf("trace%0d", line)));
`endif
    wait_done(serial + 1);
    check_recovery(what, abort_cycle, serial);
    reap(2);

    // The next decode must find the frame the aborted job left, unless the decoder had already taken it
    left = 1'b0;
    for (int unsigned candidate = line; candidate < line + 2 && candidate < case_jobs.size(); candidate++) begin
      bit same = 1'b1;
      read_words($sformatf("job%0d.hex", candidate), model_words);
      foreach (model_words[w]) if (mem.peek(jobs[serial+1].out_addr + 64'(8 * w)) !== model_words[w]) same = 1'b0;
      if (same) begin
        if (32'(jobs[serial+1].status) != case_jobs[candidate].status || jobs[serial+1].iters_used != case_jobs[candidate].iters ||
            jobs[serial+1].corrected_bits != case_jobs[candidate].corrected)
          fail($sformatf("%s: next decode %s, %0d iterations, %0d corrected, the model's %0d, %0d and %0d", what,
                         status_name(jobs[serial+1].status), jobs[serial+1].iters_used, jobs[serial+1].corrected_bits,
                         case_jobs[candidate].status, case_jobs[candidate].iters, case_jobs[candidate].corrected));
        left = (candidate == line);
        if (!left && !started) fail($sformatf("%s: the frame was dropped although the decoder had not started", what));
        note($sformatf("%s: decoder %s, the next decode took the %s frame", what,
                       boundary ? "started within the abort's clock" : started ? "started before the abort" : "idle",
                       left ? "same" : "following"));
        line = candidate + 1;
        break;
      end
      if (candidate == line + 1 || candidate + 1 == case_jobs.size())
        fail($sformatf("%s: the next decode matches neither frame the model expects", what));
    end

    // ENCODE aborted at the same delay, then an ENCODE that runs through
    what = $sformatf("ENCODE aborted %0d cycles after its fetch", delays[i]);
    note(what);
    serial = jobs.size();
    frames_before = sink.frames();
    job = new_job(OP_ENCODE, 1, 1, 2'b00);
    expect_status(job, ST_ABORTED);
    fill_source(job, words);
    post(job, 1'b0);
    encode_frame(slots[1], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), {
                 32'(case_get("marker_hi")), 32'(case_get("marker_lo"))}, frame);
    job = new_job(OP_ENCODE, 1, 1, 2'b00);
    expect_status(job, ST_OK);
    fill_source(job, words);
    post(job, 1'b0);
    ring_tail();
    wait_fetch(serial);
    wait_until(longint'(jobs[serial].fetch_cycle) + longint'(delays[i]));
    abort_cycle = cycle;
    abort_job(jobs[serial].index);
    wait_done(serial + 1);
    check_recovery(what, abort_cycle, serial);
    reap(2);
    if (sink.frames() == frames_before + 2) begin
      int unsigned length = sink.frame_length(frames_before);
      int unsigned wrong = 0;
      if (!sink.frame_error[frames_before]) fail($sformatf("%s: the aborted frame ended without tuser", what));
      if (length > ABORT_ENCODE_BITS) fail($sformatf("%s: %0d bits sent before the frame ended", what, length));
      for (int unsigned b = 0; b + 1 < length && b < frame.size(); b++)
        if (sink.frame_bit(frames_before, b) != frame[b]) wrong++;
      if (wrong != 0) fail($sformatf("%s: %0d of the %0d bits sent differ from the frame", what, wrong, length));
      note($sformatf("%s: %0d bits sent, ended with tlast and tuser", what, length));
      frames_before++;
    end else if (sink.frames() == frames_before + 1) begin
      note($sformatf("%s: no bit sent", what));
    end else begin
      fail($sformatf("%s: %0d modulator frames, expected 1 or 2", what, sink.frames() - frames_before));
    end
    encode_frame(slots[1], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), {
                 32'(case_get("marker_hi")), 32'(case_get("marker_lo"))}, frame);
    check_frame(frames_before, frame, 1'b0, $sformatf("ENCODE after the one %s", what.substr(7, what.len() - 1)));
  end
endtask
