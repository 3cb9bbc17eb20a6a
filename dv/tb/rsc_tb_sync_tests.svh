// Frame writer tests

localparam int unsigned SYNC_RECORD_FIELDS = 10;
localparam int unsigned SYNC_KIND_LOSS = 2;
localparam int unsigned SYNC_SETTLE = 600;

typedef struct {
  int unsigned kind;
  int unsigned slot;
  int unsigned max_iter;
  int unsigned stop;
  int unsigned status;
  int unsigned iters;
  int unsigned corrected;
  int offset;
  bit inverted;
  bit flywheel;
} sync_record_t;

sync_record_t sync_records[$];

// Trial folders and record lists of dv/tb/rsc_tb_sync_vectors.py
function automatic void read_sync_trials(output string trials[$]);
  int fd;
  string name;
  trials.delete();
  fd = $fopen(case_path("trials.txt"), "r");
  if (fd == 0) begin
    fail("cannot open trials.txt");
    return;
  end
  while ($fscanf(fd, "%s", name) == 1) trials.push_back(name);
  $fclose(fd);
endfunction

function automatic void read_sync_records(string trial);
  int fd;
  int field[SYNC_RECORD_FIELDS];
  sync_record_t entry;
  sync_records.delete();
  fd = $fopen(case_path({trial, "/jobs.txt"}), "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s/jobs.txt", trial));
    return;
  end
  forever begin
    int got = 0;
    for (int i = 0; i < int'(SYNC_RECORD_FIELDS); i++) got += $fscanf(fd, "%d", field[i]);
    if (got != int'(SYNC_RECORD_FIELDS)) break;
    entry.kind = field[0];
    entry.slot = field[1];
    entry.max_iter = field[2];
    entry.stop = field[3];
    entry.status = field[4];
    entry.iters = field[5];
    entry.corrected = field[6];
    entry.offset = field[7];
    entry.inverted = field[8][0];
    entry.flywheel = field[9][0];
    sync_records.push_back(entry);
  end
  $fclose(fd);
  if (sync_records.size() != case_get("records"))
    fail($sformatf("%s/jobs.txt has %0d records, expected %0d", trial, sync_records.size(), case_get("records")));
endfunction

// DECODE job for one record, with the model's decode of a frame or SYNC_LOST for a loss
function automatic job_t sync_job(string trial, int unsigned index);
  sync_record_t entry = sync_records[index];
  job_t job = new_job(OP_DECODE, entry.slot, entry.max_iter, 2'(entry.stop));
  if (entry.kind == SYNC_KIND_LOSS) begin
    expect_status(job, ST_SYNC_LOST);
    return job;
  end
  job.status_mask = 8'(1) << entry.status;
  job.check_iters = 1'b1;
  job.iters = entry.iters;
  job.check_corrected = 1'b1;
  job.corrected = entry.corrected;
  job.check_data = 1'b1;
  read_words($sformatf("%s/job%0d.hex", trial, index), job.data);
  job.check_sync = 1'b1;
  job.sync_valid = 1'b1;
  job.sync_offset = entry.offset;
  job.inverted = entry.inverted;
  job.flywheel = entry.flywheel;
`ifndef RSC_GATE_LEVEL
  dut.u_decoder.u_ext_mon.expect_trace(job.out_addr, case_path($sformatf("%s/trace%0d", trial, index)));
`endif
  return job;
endfunction

// Queue symbols up to a stream position and wait until the input has taken them
task automatic sync_stream_to(ref logic [6:0] symbols[$], ref int unsigned pushed, input int unsigned upto);
  while (pushed < upto && pushed < symbols.size()) begin
    src_a.queue.push_back(symbols[pushed]);
    pushed++;
  end
  src_a.wait_empty();
endtask

// Run one trial with its bring-up, a job for every record, the stream and the counters
task automatic sync_trial(string trial);
  logic [6:0] symbols[$];
  int unsigned pushed = 0;
  logic [31:0] value;
  job_t job;

  note($sformatf("trial %s", trial));
  if (!read_case({trial, "/case.txt"})) begin
    fail($sformatf("no %s/case.txt from the vector script", trial));
    return;
  end
  read_sync_records(trial);
  read_hex_rows({trial, "/outer.hex"}, outer_rows);
  read_hex_rows({trial, "/inner.hex"}, inner_rows);
  load_tables(outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"));
  for (int unsigned s = 0; s < case_get("slots"); s++) begin
    program_slot(s, phase_slot(s));
    if (slot_n(s) != case_get($sformatf("slot%0d_n", s)))
      fail($sformatf("slot %0d: N %0d here, %0d in the model", s, slot_n(s), case_get($sformatf("slot%0d_n", s))));
  end
  setup_rings(4, 4);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  fast_memory();

  // Channel A alone at unit weight
  setup_rx(0, 1'b1, 1'b0, 8, 8, {32'(case_get("marker_hi")), 32'(case_get("marker_lo"))}, case_get("acquire"),
           case_get("track"), case_get("misses"));
  enable(1'b1, 1'b0);
  foreach (sync_records[r]) post(sync_job(trial, r));
  enable(1'b1, 1'b1);

  // Change the receive slot with the stream stopped halfway through a frame
  read_symbols({trial, "/chan_a.hex"}, symbols);
  if (case_values.exists("switch_at")) begin
    sync_stream_to(symbols, pushed, case_get("switch_at"));
    wait_cycles(QUEUE_WAIT);
    expect_sync_state(SYNC_LOCK_STATE, "SYNC_STATE before the receive slot change");
    note($sformatf("receive slot %0d from stream position %0d", case_get("switch_slot"), pushed));
    enable(1'b1, 1'b0);
    reg_write(REG_RX_SLOT, 32'(case_get("switch_slot")));
    enable(1'b1, 1'b1);
  end
  sync_stream_to(symbols, pushed, symbols.size());
  note($sformatf("stream of %0d symbols taken", pushed));

  reap(sync_records.size(), 300_000);
  wait_cycles(SYNC_SETTLE);

  // Counters and the loss interrupt
  reg_expect(REG_STAT_FRAMES, case_get("stat_frames"), '1, {trial, ": STAT_FRAMES"});
  reg_expect(REG_STAT_FLYWHEEL, case_get("stat_flywheel"), '1, {trial, ": STAT_FLYWHEEL"});
  reg_expect(REG_STAT_SLIPS, case_get("stat_slips"), '1, {trial, ": STAT_SLIPS"});
  reg_expect(REG_STAT_LOSSES, case_get("stat_losses"), '1, {trial, ": STAT_LOSSES"});
  reg_expect(REG_STAT_BASE + 12'h08, case_get("stat_losses"), '1, {trial, ": STAT_SYNC_LOST"});
  reg_expect(REG_STAT_BASE + 12'h18, 0, '1, {trial, ": STAT_DESC_ERR"});
  reg_expect(REG_ERR_COUNT, 0, 32'h7, {trial, ": error log level"});
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_SYNC_LOSS] != (case_get("stat_losses") != 0))
    fail($sformatf("%s: IRQ_STATUS 0x%02h, SYNC_LOSS expected %0d", trial, value, case_get("stat_losses") != 0));
endtask

// Run every trial of a case, with a reset between two trials
task automatic sync_case(string name);
  string trials[$];
  run_script($sformatf("python3 dv/tb/rsc_tb_sync_vectors.py %s %s %0d %s", name, build_name(), seed, out_dir));
  if (errors != 0) return;
  read_sync_trials(trials);
  foreach (trials[t]) begin
    if (t != 0) apply_reset(10);
    sync_trial(trials[t]);
  end
endtask

task automatic test_early_flywheel();
  sync_case("early_flywheel");
endtask

task automatic test_early_invert();
  sync_case("early_invert");
endtask

task automatic test_slot_change_long();
  sync_case("slot_change_long");
endtask

task automatic test_slot_change_short();
  sync_case("slot_change_short");
endtask

task automatic test_late_loss();
  sync_case("late_loss");
endtask

task automatic test_slip_loss();
  sync_case("slip_loss");
endtask
