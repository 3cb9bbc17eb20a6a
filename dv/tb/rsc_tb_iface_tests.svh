// Ring, descriptor and statistics tests

// Reserved descriptor bits all ones or random on a model case and on ENCODE jobs
task automatic test_desc_reserved();
  int unsigned ones = 0;
  int unsigned random = 0;

  reserved_fill_on = 1'b1;
  reserved_fill_count = 0;
  note("model case with reserved bits set in every descriptor");
  test_model_case();
  if (!rings_set) return;

  note("encodes with reserved bits set");
  for (int j = 0; j < 2; j++) begin
    logic [63:0] words[$];
    bit frame[$];
    int unsigned frames_before = sink.frames();
    job_t job = encode_job(words);
    post(job);
    reap(1);
    encode_frame(slots[0], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), {
                 32'(case_get("marker_hi")), 32'(case_get("marker_lo"))}, frame);
    check_frame(frames_before, frame, 1'b0, "encode with reserved descriptor bits");
  end
  reserved_fill_on = 1'b0;

  // Count the descriptors that carried every reserved bit and those with a random mix
  foreach (jobs[j]) begin
    logic [63:0] entry = SQ_BASE + 64'(32 * jobs[j].index);
    logic [63:0] word0 = mem.peek(entry) & DESC_WORD0_RESERVED;
    logic [63:0] word3 = mem.peek(entry + 24);
    if (word0 == DESC_WORD0_RESERVED && word3 == '1) ones++;
    else if (word3 != 0) random++;
  end
  note($sformatf("%0d descriptors with every reserved bit set, %0d with random reserved bits", ones, random));
  if (ones == 0 || random == 0) fail("the descriptors did not carry both reserved fills");
endtask

// Ring setup registers and one writable bit of each
localparam logic [11:0] RING_SETUP_REGS[6] = '{
    REG_SQ_BASE_LO, REG_SQ_BASE_HI, REG_SQ_SIZE, REG_CQ_BASE_LO, REG_CQ_BASE_HI, REG_CQ_SIZE
};
localparam logic [31:0] RING_SETUP_FLIPS[6] = '{
    32'h0010_0000, 32'h0000_0001, 32'h0000_0001, 32'h0010_0000, 32'h0000_0001, 32'h0000_0003
};

// Check the four ring indices
task automatic expect_ring_indices(int unsigned sq_head, int unsigned sq_tail_index, int unsigned cq_head_index,
                                   int unsigned cq_tail, string what);
  reg_expect(REG_SQ_HEAD, 32'(sq_head), '1, {what, ": SQ_HEAD"});
  reg_expect(REG_SQ_TAIL, 32'(sq_tail_index), '1, {what, ": SQ_TAIL"});
  reg_expect(REG_CQ_HEAD, 32'(cq_head_index), '1, {what, ": CQ_HEAD"});
  reg_expect(REG_CQ_TAIL, 32'(cq_tail), '1, {what, ": CQ_TAIL"});
endtask

// Change both ring sizes with the rings empty and the job engine stopped
task automatic resize_rings(int unsigned sq_size_log2, int unsigned cq_size_log2);
  int unsigned index_sq = sq_tail;
  int unsigned index_cq = cq_head;
  enable(1'b0, 1'b0);
  reg_poll(REG_STATUS, 32'h1, 32'h0, 100_000, "STATUS.BUSY before a ring size change");
  expect_ring_indices(index_sq, index_sq, index_cq, index_cq, "rings empty before the size change");
  note($sformatf("ring sizes %0d and %0d entries to %0d and %0d at indices %0d and %0d", 1 << sq_log2, 1 << cq_log2,
                 1 << sq_size_log2, 1 << cq_size_log2, index_sq, index_cq));
  reg_write(REG_SQ_SIZE, 32'(sq_size_log2));
  reg_write(REG_CQ_SIZE, 32'(cq_size_log2));
  sq_log2 = sq_size_log2;
  cq_log2 = cq_size_log2;
  mem.fill(CQ_BASE, (1 << cq_size_log2) * 2, POISON);
  reg_expect(REG_SQ_SIZE, 32'(sq_size_log2), '1, "SQ_SIZE after the change");
  reg_expect(REG_CQ_SIZE, 32'(cq_size_log2), '1, "CQ_SIZE after the change");
  expect_ring_indices(index_sq, index_sq, index_cq, index_cq, "indices after the size change");
  enable(1'b1, 1'b0);
endtask

// ENCODE jobs in groups that fit both rings, each frame against the testbench encoder
task automatic run_encodes(int unsigned count);
  int unsigned room = ((sq_log2 < cq_log2) ? (1 << sq_log2) : (1 << cq_log2)) - 1;
  while (count != 0) begin
    int unsigned group = (count < room) ? count : room;
    int unsigned frames_before = sink.frames();
    logic [63:0] words[$][$];
    for (int unsigned j = 0; j < group; j++) begin
      logic [63:0] source[$];
      job_t job = encode_job(source);
      words.push_back(source);
      post(job);
    end
    reap(group);
    foreach (words[j]) begin
      bit frame[$];
      encode_frame(slots[0], words[j], outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
      check_frame(frames_before + j, frame, 1'b0, "encode after a ring size change");
    end
    count -= group;
  end
endtask

// A ring size change moves no index, and jobs continue at the entries the indices name
task automatic test_ring_resize();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  job_t  job;

  bring_up(cfg, 4, 2);
  note("three jobs in a submission ring of 16 and a completion ring of 4");
  run_encodes(3);
  expect_ring_indices(3, 3, 3, 3, "after three jobs");

  note("shrink the submission ring, grow the completion ring, then wrap both");
  resize_rings(2, 3);
  run_encodes(6);
  expect_ring_indices(1, 1, 1, 1, "after six more jobs");

  note("grow the submission ring past its old size, shrink the completion ring");
  resize_rings(5, 2);
  run_encodes(3);
  expect_ring_indices(4, 4, 0, 0, "after three more jobs");

  note("decode a generated frame on the resized rings");
  start_rx(3);
  job = decode_job(2);
  expect_sync_fields(job, 1'b0);
  post(job);
  reap(1);
  expect_ring_indices(5, 5, 1, 1, "after the decode");
endtask

// Try each ring setup register with a changed value, expecting PSLVERR and no change
task automatic expect_ring_setup_refused(string what);
  foreach (RING_SETUP_REGS[r]) begin
    logic [31:0] old_value;
    logic [31:0] new_value;
    bit slverr;
    reg_read(RING_SETUP_REGS[r], old_value);
    apb.write(RING_SETUP_REGS[r], old_value ^ RING_SETUP_FLIPS[r], slverr);
    reg_read(RING_SETUP_REGS[r], new_value);
    if (!slverr || new_value != old_value)
      fail($sformatf("%s: write to 0x%03h gave PSLVERR %0d and reads 0x%08h, expected PSLVERR and 0x%08h", what,
                     RING_SETUP_REGS[r], slverr, new_value, old_value));
  end
  note($sformatf("%s: every ring setup write refused", what));
endtask

// Write each ring setup register with a changed value and back, expecting both accepted
task automatic expect_ring_setup_accepted(string what);
  foreach (RING_SETUP_REGS[r]) begin
    logic [31:0] old_value;
    reg_read(RING_SETUP_REGS[r], old_value);
    reg_write(RING_SETUP_REGS[r], old_value ^ RING_SETUP_FLIPS[r]);
    reg_expect(RING_SETUP_REGS[r], old_value ^ RING_SETUP_FLIPS[r], '1, what);
    reg_write(RING_SETUP_REGS[r], old_value);
    reg_expect(RING_SETUP_REGS[r], old_value, '1, what);
  end
  note($sformatf("%s: every ring setup write accepted", what));
endtask

// Ring setup is refused while a job is in flight with CTRL.ENABLE at 0
task automatic test_ring_setup_busy();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  logic [31:0] status;
  job_t job;

  bring_up(cfg);
  expect_ring_setup_refused("idle with ENABLE at 1");

  note("a DECODE job waits for its frame");
  job = decode_job(2);
  expect_sync_fields(job, 1'b0);
  post(job);
  wait_fetch(0);
  wait_cycles(100);
  expect_ring_setup_refused("job in flight with ENABLE at 1");

  note("clear CTRL.ENABLE with the job in flight");
  enable(1'b0, 1'b0);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_BUSY]) fail($sformatf("STATUS 0x%08h without BUSY while the job waits for its frame", status));
  expect_ring_setup_refused("job in flight with ENABLE at 0");

  note("send frames, the job completes with ENABLE still 0");
  setup_rx_generated(0);
  for (int f = 0; f < 3; f++) push_random_frame(slot_n(0));
  reg_write(REG_CTRL, CTRL_RX_ENABLE);
  reap(1);
  reg_poll(REG_STATUS, 32'h1, 32'h0, 10_000, "STATUS.BUSY after the completion");
  expect_ring_setup_accepted("idle with ENABLE at 0");

  note("ENABLE set again, then a second job on the same rings");
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_RX_ENABLE);
  expect_ring_setup_refused("idle with ENABLE at 1 after the job");
  job = decode_job(2);
  expect_sync_fields(job, 1'b0);
  post(job);
  reap(1);
endtask

// Quiet cycles that show the input has stopped
localparam int unsigned SETTLE_CYCLES = 2000;

// Starts of a hold-back at the stream ports: both channels valid and not taken, until a pair is taken
bit hold_watch;
bit holding;
int unsigned hold_starts;

// Count no hold before the first pair taken, because ready rises only after the CTRL write
always @(posedge clk) begin
  if (!rst_n || !hold_watch) begin
    holding <= 1'b1;
  end else if (s_a_tvalid && s_b_tvalid && !s_a_tready) begin
    if (!holding) hold_starts++;
    holding <= 1'b1;
  end else if (s_a_tvalid && s_a_tready) begin
    holding <= 1'b0;
  end
end

// Wait until the sources have sent nothing for a while
task automatic wait_input_settled();
  int unsigned last_sent = src_a.sent;
  int unsigned quiet = 0;
  while (quiet < SETTLE_CYCLES) begin
    @(posedge clk);
    quiet = (src_a.sent == last_sent) ? quiet + 1 : 0;
    last_sent = src_a.sent;
  end
endtask

task automatic expect_counter(logic [11:0] address, int unsigned expected, string what);
  reg_expect(address, 32'(expected), '1, what);
endtask

// STAT_OVERFLOWS with the frame buffers full, STAT_DESKEWS with one channel slipped or inverted at a time
task automatic test_stat_counters();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  int unsigned frame_len;
  int unsigned frames = 6;
  int unsigned holds = 0;
  int unsigned decoded = 0;
  job_t job;

  bring_up(cfg);
  enable(1'b1, 1'b0);
  setup_rx_generated(0);
  frame_len = MARKER_LEN + slot_n(0);

  note("frames with no job posted: the third frame waits for a buffer");
  for (int unsigned f = 0; f <= frames; f++) push_random_frame(slot_n(0));
  hold_starts = 0;
  hold_watch  = 1'b1;
  enable(1'b1, 1'b1);

  // Free one buffer at a time, each time after the input has stopped
  forever begin
    wait_input_settled();
    if (src_a.pending() == 0) break;
    holds++;
    note($sformatf("input held with %0d symbols taken, hold %0d", src_a.sent, holds));
    if (holds == 1 && (src_a.sent < 2 * frame_len || src_a.sent >= 3 * frame_len))
      fail($sformatf("first hold after %0d symbols, expected inside the third frame (%0d to %0d)", src_a.sent,
                     2 * frame_len, 3 * frame_len));
    expect_counter(REG_STAT_OVERFLOWS, holds, "STAT_OVERFLOWS while the input is held");
    if (hold_starts != holds) fail($sformatf("%0d holds seen at the ports, expected %0d", hold_starts, holds));
    job = decode_job(2);
    expect_sync_fields(job, 1'b0);
    post(job);
    reap(1);
    decoded++;
  end

  // Every frame after the second waited once, the closing frame included
  if (holds != frames - 1) fail($sformatf("%0d holds for %0d frames, expected %0d", holds, frames + 1, frames - 1));
  for (int unsigned f = decoded; f < frames; f++) begin
    job = decode_job(2);
    expect_sync_fields(job, 1'b0);
    post(job);
  end
  reap(frames - decoded);
  expect_counter(REG_STAT_OVERFLOWS, holds, "STAT_OVERFLOWS after the frames");
  expect_counter(REG_STAT_DESKEWS, 0, "STAT_DESKEWS with aligned channels");

  // The next marker closes the open frame, so nine frames follow it here and the last stays open
  note("deskew: channel B slipped, then inverted, then channel A slipped");
  for (int unsigned f = 0; f < 9; f++) push_random_frame(slot_n(0));

  // Repeat three symbols of channel B in frame 1, invert it from frame 3 on, drop two of channel A in frame 5
  src_b.invert(3 * frame_len, src_b.queue.size());
  src_b.slip(frame_len + 300, 3);
  src_a.slip(5 * frame_len + 300, -2);
  for (int unsigned f = 0; f < 9; f++) begin
    job = decode_job(2);
    expect_sync_fields(job, 1'b0);
    post(job);
  end
  reap(9);
  hold_watch = 1'b0;
  expect_counter(REG_STAT_DESKEWS, 3, "STAT_DESKEWS after three single-channel changes");
  expect_counter(REG_STAT_OVERFLOWS, hold_starts, "STAT_OVERFLOWS against the holds seen at the ports");
  expect_counter(REG_STAT_SLIPS, 0, "STAT_SLIPS");
  expect_counter(REG_STAT_INVERSIONS, 0, "STAT_INVERSIONS");
  expect_counter(REG_STAT_LOSSES, 0, "STAT_LOSSES");
  note($sformatf("%0d holds in all", hold_starts));

  note("any write clears both counters");
  reg_write(REG_STAT_OVERFLOWS, 32'h0);
  reg_write(REG_STAT_DESKEWS, 32'h1);
  expect_counter(REG_STAT_OVERFLOWS, 0, "STAT_OVERFLOWS after a write");
  expect_counter(REG_STAT_DESKEWS, 0, "STAT_DESKEWS after a write");
endtask
