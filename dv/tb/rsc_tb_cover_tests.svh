// Top-level tests for the cover points that the other tests leave unhit

longint unsigned data_aw_cycles[$];
event data_aw_seen;

// Note every data write burst
always @(posedge clk) begin
  if (rst_n && m_axi_awvalid && m_axi_awready && !in_cq(m_axi_awaddr)) begin
    data_aw_cycles.push_back(cycle);
    ->data_aw_seen;
  end
end

// Abort a decode while its descriptor is fetched, while it waits for a frame and while it writes its data
task automatic cover_abort();
  slot_t cfg = make_slot(1024, 1, 16'h3, 1);
  job_t job;
  int unsigned serial;
  longint unsigned abort_cycle;

  bring_up(cfg);

  note("abort during the descriptor fetch");
  mem.read_latency = 120;
  serial = jobs.size();
  job = decode_job(4);
  expect_status(job, ST_ABORTED);
  post(job);
  wait_fetch(serial);
  abort_job(jobs[serial].index);
  abort_cycle = cycle;
  wait_done(serial);
  if (jobs[serial].done_cycle != 0 && jobs[serial].fetch_cycle + 120 < abort_cycle)
    fail("abort arrived after the descriptor had returned");
  reap(1);
  mem.read_latency = 40;

  note("abort while the job waits for a frame");
  serial = jobs.size();
  job = decode_job(4);
  expect_status(job, ST_ABORTED);
  post(job);
  wait_fetch(serial);
  wait_cycles(400);
  abort_job(jobs[serial].index);
  abort_cycle = cycle;
  wait_done(serial);
  check_recovery("abort while waiting for a frame", abort_cycle, serial, 1'b0);
  reap(1);

  note("abort while the packer writes the decoded data");
  start_rx(4);
  serial = jobs.size();
  job = decode_job(2);
  expect_status(job, ST_ABORTED);
  post(job);
  wait_fetch(serial);
  @(data_aw_seen);
  abort_job(jobs[serial].index);
  abort_cycle = cycle;
  wait_done(serial);
  check_recovery("abort during the data write", abort_cycle, serial, 1'b0);
  reap(1);

  note("a decode after the aborts");
  job = decode_job(2);
  post(job);
  reap(1);
endtask

// Abort a decode shortly after the outer half of its second iteration starts
task automatic cover_abort_outer();
  slot_t cfg = make_slot(1024, 1, 16'h3, 1);
  job_t job;
  int unsigned serial;
  int unsigned outer_halves = 0;
  longint unsigned abort_cycle;

  bring_up(cfg);
  fast_memory();
  start_rx(4);
  wait_frames(1, "first frame");

  note("abort in the outer half of iteration 2");
  serial = jobs.size();
  job = decode_job(8);
  expect_status(job, ST_ABORTED);
  post(job);
  wait_fetch(serial);
`ifdef RSC_GATE_LEVEL
  fail("the outer half start is read from the iteration controller, which the netlist does not have");
`else
  while (outer_halves < 2) begin
    @(posedge clk);
    if (dut.u_decoder.u_iter_ctrl.outer_start) outer_halves++;
  end
`endif
  wait_cycles(20);
  abort_job(jobs[serial].index);
  abort_cycle = cycle;
  wait_done(serial);
  check_recovery("abort in an outer half", abort_cycle, serial, 1'b0);
  reap(1);

  note("a decode after the abort");
  job = decode_job(2);
  post(job);
  reap(1);
endtask

// Wrap both rings of four entries twice
task automatic cover_rings();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);

  bring_up(cfg, 2, 2);
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 3; i++) begin
      job_t job = bad_job(8'h00);
      post(job);
    end
    reap(3);
  end
  reg_expect(REG_SQ_HEAD, 32'(9 % 4), '1, "SQ_HEAD after nine jobs");
  reg_expect(REG_CQ_TAIL, 32'(9 % 4), '1, "CQ_TAIL after nine jobs");
endtask

// Decode a case whose permutation reads an outer tail bit in the last segment's warm-up
task automatic cover_tail_warm_up();
  string command = $sformatf(
      "python3 dv/tb/rsc_tb_cover_vectors.py tail_warm_up %0d %0d %s", S, seed, out_dir
  );
  note($sformatf("running %s", command));
  if ($system(command) != 0) begin
    fail("cover vector generation failed");
    return;
  end
  test_model_case();
endtask

// A parity error in E_i2o in the middle of a decode
task automatic cover_i2o_parity();
  slot_t cfg = make_slot(1024, 1, 16'h3, 1);
  job_t job;
  int unsigned serial;
  int unsigned words;

  bring_up(cfg);
  fast_memory();
  start_rx(4);
  wait_frames(1, "first frame");

  note("flip E_i2o during iteration 2");
  serial = jobs.size();
  job = decode_job(8);
  expect_status(job, ST_PARITY);
  post(job);
  wait_fetch(serial);

  // Flip as the outer half of iteration 2 starts, after the inner half has written every word and before the outer
  // half reads them. A fixed delay would land elsewhere at two steps a clock.
  wait_decode_point(POINT_OUTER, 2, "E_i2o flip");
  words = (slot_n(0) / S + 1) / 2;
  for (int unsigned bank = 0; bank < S; bank++)
    for (int unsigned word = 0; word < words; word++) queue_flip(MEM_EXT_I2O, 0, bank, word, 0);
  apply_flips();
  note($sformatf("flipped bit 0 of E_i2o words 0 to %0d in every bank", words - 1));
  reap(1);
  expect_error(ERR_SRC_PARITY, 8'(MEM_EXT_I2O), jobs[serial].index, 64'h0, 1'b0);

  note("a decode after the E_i2o error");
  job = decode_job(2);
  post(job);
  reap(1);
endtask

// Random symbols without a marker on both channels
function automatic void push_noise(int unsigned count);
  for (int unsigned i = 0; i < count; i++) begin
    logic signed [5:0] symbol = 6'($signed($urandom_range(14)) - 7);
    src_a.push(symbol, 1'b0);
    src_b.push(symbol, 1'b0);
  end
endfunction

// A marker that is not followed by another one sends the synchronizer from verify back to search
task automatic cover_verify_fail();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  logic [31:0] value;

  bring_up(cfg);
  enable(1'b1, 1'b0);
  setup_rx_generated(0);
  push_random_frame(slot_n(0));
  push_noise(slot_n(0) + MARKER_LEN);
  for (int f = 0; f < 4; f++) push_random_frame(slot_n(0));
  enable(1'b1, 1'b1);

  note("wait for lock after the failed verify");
  reg_poll(REG_STATUS, 32'(((1 << SYNC_STATE_W) - 1) << STATUS_SYNC_STATE),
           32'(SYNC_LOCK) << STATUS_SYNC_STATE, 200_000, "synchronizer lock");
  reg_read(REG_STAT_LOSSES, value);
  if (value != 0) fail($sformatf("%0d losses reported, a failed verify is not a loss", value));
endtask

// Markers that stop for longer than the flywheel lead to a loss record and a SYNC_LOST completion
task automatic cover_sync_lost();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  job_t job;
  int unsigned serial;
  bit lost = 1'b0;
  logic [31:0] value;

  bring_up(cfg);
  enable(1'b1, 1'b0);
  setup_rx_generated(0);
  for (int f = 0; f < 3; f++) push_random_frame(slot_n(0));
  push_noise(5 * (slot_n(0) + MARKER_LEN));
  for (int f = 0; f < 3; f++) push_random_frame(slot_n(0));
  enable(1'b1, 1'b1);

  note("decode until the loss record is reached");
  for (int j = 0; j < 8 && !lost; j++) begin
    serial = jobs.size();
    job = decode_job(2);
    allow_status(job, ST_SYNC_LOST);
    job.check_iters = 1'b0;
    post(job);
    reap(1, 400_000);
    lost = jobs[serial].status == ST_SYNC_LOST;
  end
  if (!lost) fail("no SYNC_LOST completion after the markers stopped");
  reg_read(REG_STAT_LOSSES, value);
  if (value != 1) fail($sformatf("%0d losses counted, expected 1", value));
endtask

task automatic test_cover();
  string name;
  if (!$value$plusargs("cover=%s", name)) name = "missing";
  case (name)
    "abort": cover_abort();
    "abort_outer": cover_abort_outer();
    "rings": cover_rings();
    "tail_warm_up": cover_tail_warm_up();
    "i2o_parity": cover_i2o_parity();
    "verify_fail": cover_verify_fail();
    "sync_lost": cover_sync_lost();
    default: fail($sformatf("unknown cover test %s", name));
  endcase
endtask
