// Receive enable, interrupt and status priority tests

localparam int unsigned SYNC_SEARCH_STATE = 0;
localparam int unsigned SYNC_LOCK_STATE = 2;
localparam int unsigned SYNC_FLYWHEEL_STATE = 3;
localparam logic [31:0] SYNC_STATE_MASK = 32'h0000_0700;

// irq over the last 64 edges, its first rise after a watch starts, stream handshakes and error responses
bit irq_history[64];
bit irq_watch;
longint unsigned irq_first_high_edge;
bit ready_high_seen;
int unsigned ready_high_edges;
longint unsigned ready_high_first_edge;
longint unsigned ready_high_last_edge;
bit taken_seen;
longint unsigned irq_status_write_edge;
longint unsigned irq_enable_write_edge;
longint unsigned read_error_edge;
longint unsigned write_error_edge;
event read_error_seen;
event write_error_seen;

always @(posedge clk) begin
  irq_history[cycle%64] = irq;
  if (irq_watch && irq === 1'b1) begin
    irq_first_high_edge = cycle;
    irq_watch = 1'b0;
  end
  if (rst_n && (s_a_tready || s_b_tready)) begin
    if (!ready_high_seen) ready_high_first_edge = cycle;
    ready_high_seen = 1'b1;
    ready_high_last_edge = cycle;
    ready_high_edges++;
  end
  if (rst_n && ((s_a_tvalid && s_a_tready) || (s_b_tvalid && s_b_tready))) taken_seen = 1'b1;
  if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite) begin
    if (apb_paddr == REG_IRQ_STATUS) irq_status_write_edge = cycle;
    if (apb_paddr == REG_IRQ_ENABLE) irq_enable_write_edge = cycle;
  end
  if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rresp != AXI_RESP_OKAY) begin
    read_error_edge = cycle;
    ->read_error_seen;
  end
  if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bresp != AXI_RESP_OKAY) begin
    write_error_edge = cycle;
    ->write_error_seen;
  end
end

// Check irq one and two edges after the edge that ended an event
task automatic check_irq_edges(longint unsigned event_edge, bit first_level, bit second_level, string what);
  bit seen[2];
  while (cycle <= event_edge + 3) @(posedge clk);
  seen[0] = irq_history[(event_edge+1)%64];
  seen[1] = irq_history[(event_edge+2)%64];
  if (seen[0] !== first_level || seen[1] !== second_level)
    fail($sformatf("%s: irq %b and %b one and two edges after edge %0d, expected %b and %b", what, seen[0],
                   seen[1], event_edge, first_level, second_level));
  else note($sformatf("%s: irq %b then %b after edge %0d", what, first_level, second_level, event_edge));
endtask

function automatic void expect_sync_fields(ref job_t job, input bit flywheel);
  job.check_sync = 1'b1;
  job.sync_valid = 1'b1;
  job.sync_offset = 0;
  job.inverted = 1'b0;
  job.flywheel = flywheel;
endfunction

task automatic expect_sync_state(int unsigned state, string what);
  reg_expect(REG_STATUS, 32'(state) << 8, SYNC_STATE_MASK, what);
endtask

// Generated frame whose marker is replaced by noise of the same length
function automatic void push_frame_without_marker(int unsigned n);
  for (int unsigned i = 0; i < MARKER_LEN + n; i++) begin
    logic signed [5:0] symbol = 6'($signed($urandom_range(14)) - 7);
    src_a.push(symbol, 1'b0);
    src_b.push(symbol, 1'b0);
  end
endfunction

// Clear CTRL.RX_ENABLE inside a frame: ready drops, the synchronizer and the captured frame stay
task automatic test_rx_disable_hold();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  int unsigned frame_len;
  int unsigned sent_at_stop;
  longint unsigned stop_edge;
  job_t job;

  bring_up(cfg);
  fast_memory();
  enable(1'b1, 1'b0);
  setup_rx_generated(0);
  frame_len = MARKER_LEN + slot_n(0);
  for (int f = 0; f < 6; f++) push_random_frame(slot_n(0));
  enable(1'b1, 1'b1);

  // Stop halfway through frame 1, once frame 0 is queued
  while (src_a.sent < frame_len + MARKER_LEN + 250) @(posedge clk);
  enable(1'b1, 1'b0);

  // Clear the flags before the edge that ends the cycle after the access cycle
  taken_seen = 1'b0;
  ready_high_seen = 1'b0;
  ready_high_edges = 0;
  stop_edge = ctrl_write_edge;
  sent_at_stop = src_a.sent;
  note($sformatf("receive path disabled at edge %0d with %0d symbols taken", stop_edge, sent_at_stop));

  note("frame 0 decodes while the receive path is disabled");
  expect_sync_state(SYNC_LOCK_STATE, "SYNC_STATE after RX_ENABLE cleared");
  job = decode_job(2);
  expect_sync_fields(job, 1'b0);
  post(job);
  reap(1, 100_000);

  note("the job on frame 1 waits for the rest of its frame");
  job = decode_job(2);
  expect_sync_fields(job, 1'b0);
  post(job);
  wait_cycles(3000);
  if (done_ptr != 1) fail("job on the unfinished frame completed while the receive path was disabled");
  reg_expect(REG_STATUS, 32'h1, 32'h1, "STATUS.BUSY with the job waiting for its frame");
  expect_sync_state(SYNC_LOCK_STATE, "SYNC_STATE 3000 cycles after RX_ENABLE cleared");
  if (src_a.sent != sent_at_stop || taken_seen)
    fail($sformatf("%0d symbols taken while the receive path was disabled", src_a.sent - sent_at_stop));
  if (ready_high_seen)
    fail($sformatf("stream ready high at %0d edges while the receive path was disabled, %0d to %0d edges after the access edge",
                   ready_high_edges, ready_high_first_edge - stop_edge, ready_high_last_edge - stop_edge));

  note("enable the receive path again");
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_RX_ENABLE);
  for (int j = 0; j < 2; j++) begin
    job = decode_job(2);
    expect_sync_fields(job, 1'b0);
    post(job);
  end
  reap(3);
  reg_expect(REG_STAT_LOSSES, 0, '1, "STAT_LOSSES");
  reg_expect(REG_STAT_SLIPS, 0, '1, "STAT_SLIPS");
  reg_expect(REG_STAT_FLYWHEEL, 0, '1, "STAT_FLYWHEEL");
endtask

// Stream ready stays low while the receive slot is not committed, not valid or S does not divide its N
task automatic test_rx_slot_unusable();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  slot_t bad_k = make_slot(128, 1, 16'h3, 1);
  slot_t odd_n = make_slot(66, 2, 16'h7, 1);
  logic [31:0] frames;
  job_t job;

  bring_up(cfg);
  bad_k.k = 32;
  enable(1'b1, 1'b0);
  setup_rx(1, 1'b1, 1'b1, 8, 8, TB_MARKER, 1200, 1000, 3);
  for (int f = 0; f < 4; f++) push_random_frame(slot_n(0));
  ready_high_seen = 1'b0;
  enable(1'b1, 1'b1);

  note("receive slot 1 not committed");
  wait_cycles(1000);
  note("receive slot 1 committed but not valid");
  program_slot(1, bad_k, 1'b0);
  wait_cycles(1000);
  note("receive slot 1 valid, S does not divide N");
  program_slot(1, odd_n, 1'b1, 1'b0);
  wait_cycles(1000);
  if (ready_high_seen) fail("stream ready high while the receive slot was not usable");
  if (src_a.sent != 0 || src_b.sent != 0)
    fail($sformatf("%0d and %0d symbols taken while the receive slot was not usable", src_a.sent, src_b.sent));
  reg_read(REG_STAT_FRAMES, frames);
  if (frames != 0) fail($sformatf("%0d frames captured while the receive slot was not usable", frames));
  expect_sync_state(SYNC_SEARCH_STATE, "SYNC_STATE while the receive slot was not usable");

  note("receive slot 1 usable");
  program_slot(1, cfg);
  for (int j = 0; j < 2; j++) begin
    job = new_job(OP_DECODE, 1, 2, 2'b00);
    job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
    job.check_iters = 1'b1;
    job.iters = 2;
    expect_sync_fields(job, 1'b0);
    post(job);
  end
  reap(2, 200_000);
  if (src_a.sent == 0) fail("no symbol taken after the receive slot became usable");
endtask

// irq follows IRQ_STATUS and IRQ_ENABLE two edges after a completion, a W1C write or an enable write
task automatic test_irq_mask();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);
  logic [63:0] words[$];
  job_t job;

  bring_up(cfg);
  fast_memory();
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
  reg_write(REG_IRQ_STATUS, 32'h1f);
  wait_cycles(4);
  if (irq !== 1'b0) fail("irq high with IRQ_STATUS clear");

  note("a DESC_ERR job with only CPL enabled");
  job = bad_job(8'h00);
  irq_watch = 1'b1;
  post(job);
  wait_done(0, 20_000);
  check_irq_edges(cpl_done_cycles[0], 1'b0, 1'b1, "completion with CPL enabled");
  if (irq_first_high_edge != cpl_done_cycles[0] + 2)
    fail($sformatf("irq first high at edge %0d, the completion response at edge %0d", irq_first_high_edge,
                   cpl_done_cycles[0]));
  reap(1);
  expect_error(ERR_SRC_DESC, DESC_CODE_OPCODE, 0, SQ_BASE);
  reg_expect(REG_IRQ_STATUS, 32'h3, '1, "IRQ_STATUS after the DESC_ERR job");

  note("clear CPL with ERR still set but disabled");
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_CPL);
  check_irq_edges(irq_status_write_edge, 1'b1, 1'b0, "W1C of CPL");
  reg_expect(REG_IRQ_STATUS, 32'h2, '1, "IRQ_STATUS with ERR left");

  note("enable ERR, then clear the other bits");
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ERR);
  check_irq_edges(irq_enable_write_edge, 1'b0, 1'b1, "ERR enabled while set");
  reg_write(REG_IRQ_STATUS, 32'h1d);
  check_irq_edges(irq_status_write_edge, 1'b1, 1'b1, "W1C of the bits other than ERR");
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_ERR);
  check_irq_edges(irq_status_write_edge, 1'b1, 1'b0, "W1C of ERR");
  reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS cleared");

  note("an ENCODE job with every source enabled");
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  job = encode_job(words);
  irq_watch = 1'b1;
  post(job);
  wait_done(1, 100_000);
  check_irq_edges(cpl_done_cycles[1], 1'b0, 1'b1, "ENCODE completion");
  if (irq_first_high_edge != cpl_done_cycles[1] + 2)
    fail($sformatf("irq first high at edge %0d, the ENCODE completion response at edge %0d", irq_first_high_edge,
                   cpl_done_cycles[1]));
  reap(1);
  reg_expect(REG_IRQ_STATUS, 32'h1, '1, "IRQ_STATUS after the ENCODE job");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  check_irq_edges(irq_enable_write_edge, 1'b1, 1'b0, "every source disabled");
  reg_expect(REG_IRQ_STATUS, 32'h1, '1, "IRQ_STATUS kept with every source disabled");
endtask

// Frames bridged by the flywheel carry the flag, a loss raises SYNC_LOSS and its record completes SYNC_LOST
task automatic test_sync_flywheel();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  logic [31:0] value;
  job_t job;
  // Frames 0 to 10 with the markers of 2, 5, 6 and 7 missing. The third miss in a row declares loss.
  bit marker_missing[11] = '{0, 0, 1, 0, 0, 1, 1, 1, 0, 0, 0};
  // Records in order: frames 0 to 6, the loss, frame 8
  bit expect_flywheel[9] = '{0, 0, 1, 0, 0, 1, 1, 0, 0};

  bring_up(cfg);
  fast_memory();
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_SYNC_LOSS);
  enable(1'b1, 1'b0);
  setup_rx_generated(0);

  // Send frames 0 to 4 only, so that no later frame has started when the counters are read
  for (int f = 0; f < 5; f++) begin
    if (marker_missing[f]) push_frame_without_marker(slot_n(0));
    else push_random_frame(slot_n(0));
  end
  for (int r = 0; r < 4; r++) begin
    job = decode_job(1);
    expect_sync_fields(job, expect_flywheel[r]);
    post(job);
  end
  enable(1'b1, 1'b1);

  note("frames 0 to 3, one marker bridged");
  reap(4, 400_000);
  reg_expect(REG_STAT_FLYWHEEL, 1, '1, "STAT_FLYWHEEL after one missing marker");
  reg_expect(REG_STAT_LOSSES, 0, '1, "STAT_LOSSES after one missing marker");
  expect_sync_state(SYNC_LOCK_STATE, "SYNC_STATE after the bridged marker");
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_SYNC_LOSS] || !value[IRQ_CPL])
    fail($sformatf("IRQ_STATUS 0x%02h after one missing marker, expected CPL without SYNC_LOSS", value));
  if (irq !== 1'b0) fail("irq high with only SYNC_LOSS enabled and no loss");

  note("three missing markers declare loss");
  for (int f = 5; f < 11; f++) begin
    if (marker_missing[f]) push_frame_without_marker(slot_n(0));
    else push_random_frame(slot_n(0));
  end
  for (int r = 4; r < 9; r++) begin
    job = decode_job(1);
    if (r == 7) expect_status(job, ST_SYNC_LOST);
    else expect_sync_fields(job, expect_flywheel[r]);
    post(job);
  end
  reap(5, 600_000);
  reg_expect(REG_STAT_FLYWHEEL, 3, '1, "STAT_FLYWHEEL after the loss");
  reg_expect(REG_STAT_LOSSES, 1, '1, "STAT_LOSSES after the loss");
  reg_expect(REG_STAT_SLIPS, 0, '1, "STAT_SLIPS");
  reg_expect(REG_STAT_INVERSIONS, 0, '1, "STAT_INVERSIONS");
  reg_expect(REG_STAT_BASE + 12'h08, 1, '1, "STAT_SYNC_LOST");
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_SYNC_LOSS]) fail($sformatf("IRQ_STATUS 0x%02h after the loss, SYNC_LOSS clear", value));
  wait_cycles(2);
  if (irq !== 1'b1) fail("irq low with SYNC_LOSS set and enabled");
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_SYNC_LOSS);
  check_irq_edges(irq_status_write_edge, 1'b1, 1'b0, "W1C of SYNC_LOSS");
endtask

// DESC_ERR wins over an abort during the fetch, and BUS_ERR over an abort after the error response
task automatic test_status_priority();
  slot_t cfg = make_slot(2048, 1, 16'h3, 1);
  logic [63:0] words[$];
  job_t job;
  int unsigned serial;
  int unsigned frames_before;
  int unsigned bits_before;

  bring_up(cfg);
  fast_memory();
  mem.read_latency = 60;
  mem.write_latency = 60;

  // Abort the same number of edges after the descriptor request, once for a good and once for a bad descriptor
  for (int variant = 0; variant < 2; variant++) begin
    serial = jobs.size();
    if (variant == 0) begin
      job = encode_job(words);
      expect_status(job, ST_ABORTED);
    end else begin
      job = bad_job(8'h00);
    end
    post(job);
    wait_fetch(serial, 20_000);
    wait_cycles(8);
    abort_job(jobs[serial].index);
    note($sformatf("abort of job %0d written %0d edges after its descriptor request", jobs[serial].index,
                   abort_write_edge - jobs[serial].fetch_cycle));
    if (desc_last_edges.size() > serial) fail("descriptor already read when the abort was written");
    reap(1, 20_000);
    if (variant == 1) expect_error(ERR_SRC_DESC, DESC_CODE_OPCODE, jobs[serial].index,
                                  SQ_BASE + 64'(32 * jobs[serial].index));
  end

  note("abort after the error response to an ENCODE data read");
  serial = jobs.size();
  frames_before = sink.frames();
  bits_before = sink.bits.size();
  job = encode_job(words);
  expect_status(job, ST_BUS_ERR);
  mem.inject_error(1'b0, job.in_addr, job.in_addr + 7, AXI_RESP_SLVERR, 1);
  post(job);
  @(read_error_seen);
  abort_job(jobs[serial].index);
  wait_done(serial, 20_000);
  note($sformatf("abort written %0d edges after the read error, completion response %0d edges after it",
                 abort_write_edge - read_error_edge, jobs[serial].done_cycle - abort_write_edge));
  reap(1);
  expect_error(ERR_SRC_BUS, {2'b00, BUS_KIND_READ, 2'b00, AXI_RESP_SLVERR}, jobs[serial].index, job.in_addr, 1'b0);
  if (sink.frames() != frames_before || sink.bits.size() != bits_before)
    fail("modulator beats sent by an ENCODE job that read no good data");
  mem.clear_errors();

  note("abort after the error response to a DECODE data write");
  start_rx(3);
  serial = jobs.size();
  job = decode_job(4);
  expect_status(job, ST_BUS_ERR);
  mem.inject_error(1'b1, job.out_addr, job.out_addr + 64'(8 * data_words(0)) - 1, AXI_RESP_SLVERR, 1);
  post(job);
  @(write_error_seen);
  abort_job(jobs[serial].index);
  wait_done(serial, 200_000);
  note($sformatf("abort written %0d edges after the write error, completion response %0d edges after it",
                 abort_write_edge - write_error_edge, jobs[serial].done_cycle - abort_write_edge));
  reap(1);
  expect_error(ERR_SRC_BUS, {2'b00, BUS_KIND_WRITE, 2'b00, AXI_RESP_SLVERR}, jobs[serial].index, 64'h0, 1'b0);
  mem.clear_errors();

  note("counters");
  reg_expect(REG_STAT_BASE + 12'h14, 1, '1, "STAT_ABORTED");
  reg_expect(REG_STAT_BASE + 12'h18, 1, '1, "STAT_DESC_ERR");
  reg_expect(REG_STAT_BASE + 12'h10, 2, '1, "STAT_BUS_ERR");
endtask
