// Top-level tests

`include "rsc_tb_encode.svh"

logic [10:0] outer_rows[$];
logic [10:0] inner_rows[$];

// Tables, slot 0, rings and interrupts
task automatic bring_up(slot_t cfg, int unsigned sq_size_log2 = 4, int unsigned cq_size_log2 = 4);
  read_table("trellis_outer_7_5.hex", outer_rows);
  read_table("trellis_inner_accumulator.hex", inner_rows);
  load_tables(outer_rows, 2, inner_rows, 1);
  program_slot(0, cfg);
  setup_rings(sq_size_log2, cq_size_log2);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  reg_write(REG_MARKER_LO, TB_MARKER[31:0]);
  reg_write(REG_MARKER_HI, TB_MARKER[63:32]);
  enable(1'b1, 1'b0);
endtask

// Receive path on slot 0 with generated frames already queued
task automatic start_rx(int unsigned frames, bit erased = 1'b0);
  enable(1'b0, 1'b0);
  setup_rx_generated(0);
  for (int unsigned f = 0; f < frames; f++) push_random_frame(slot_n(0), erased);
  enable(1'b1, 1'b1);
endtask

function automatic job_t decode_job(int unsigned max_iter, logic [1:0] stop = 2'b00);
  job_t job = new_job(OP_DECODE, 0, max_iter, stop);
  job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
  if (stop == 2'b00) begin
    job.check_iters = 1'b1;
    job.iters = max_iter;
  end
  return job;
endfunction

function automatic job_t encode_job(ref logic [63:0] words[$]);
  job_t job = new_job(OP_ENCODE, 0, 1, 2'b00);
  expect_status(job, ST_OK);
  fill_source(job, words);
  return job;
endfunction

function automatic job_t bad_job(logic [7:0] opcode = 8'h00);
  job_t job = new_job(opcode, 0, 4, 2'b00);
  expect_status(job, ST_DESC_ERR);
  return job;
endfunction

// Cycles from an event to the completion write and to the next descriptor fetch
function automatic void check_recovery(string what, longint unsigned event_cycle, int unsigned serial,
                                       bit next_fetched = 1'b1);
  longint unsigned to_completion = jobs[serial].done_cycle - event_cycle;
  note($sformatf("%s: completion written %0d cycles after the event", what, to_completion));
  if (jobs[serial].done_cycle == 0 || to_completion > RECOVERY_LIMIT)
    fail($sformatf("%s: completion after %0d cycles, limit %0d", what, to_completion, RECOVERY_LIMIT));
  if (next_fetched) begin
    longint unsigned to_fetch = jobs[serial+1].fetch_cycle - event_cycle;
    note($sformatf("%s: next descriptor fetched %0d cycles after the event", what, to_fetch));
    if (jobs[serial+1].fetch_cycle == 0 || to_fetch > RECOVERY_LIMIT)
      fail($sformatf("%s: next fetch after %0d cycles, limit %0d", what, to_fetch, RECOVERY_LIMIT));
  end
endfunction

function automatic void fast_memory();
  mem.ready_pct  = 100;
  mem.valid_pct  = 100;
  sink.ready_pct = 100;
endfunction

// Register reset values, access rules and PSLVERR
task automatic test_reg_reset();
  logic [11:0] ro_regs[$];
  logic [11:0] holes[$];
  logic [31:0] data;
  bit slverr;

  note("reset values");
  reg_expect(REG_ID, ID_RELEASE | 32'(STEPS << 4) | 32'(S), '1, "ID");
  reg_expect(REG_CTRL, 0, '1, "CTRL");
  reg_expect(REG_STATUS, 0, '1, "STATUS");
  reg_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS");
  reg_expect(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE");
  reg_expect(REG_ABORT, 0, '1, "ABORT");
  reg_expect(REG_HALT_CLEAR, 0, '1, "HALT_CLEAR");
  for (logic [11:0] a = REG_SQ_BASE_LO; a <= REG_SQ_HEAD; a += 4) reg_expect(a, 0, '1, "submission ring");
  for (logic [11:0] a = REG_CQ_BASE_LO; a <= REG_CQ_TAIL; a += 4) reg_expect(a, 0, '1, "completion ring");
  reg_expect(REG_RX_CHAN, 32'h0000_8801, '1, "RX_CHAN");
  reg_expect(REG_RX_SLOT, 0, '1, "RX_SLOT");
  reg_expect(REG_MARKER_LO, 0, '1, "MARKER_LO");
  reg_expect(REG_MARKER_HI, 0, '1, "MARKER_HI");
  reg_expect(REG_SYNC_THRESH, 32'h00C0_0140, '1, "SYNC_THRESH");
  reg_expect(REG_FLYWHEEL, 32'h3, '1, "FLYWHEEL");
  reg_expect(REG_CHAN_THRESH, 32'd256, '1, "CHAN_THRESH");
  for (int slot = 0; slot < NUM_SLOTS; slot++)
    for (logic [11:0] a = 0; a <= SLOT_STATUS; a += 4)
      reg_expect(REG_SLOT_BASE + REG_SLOT_STRIDE * 12'(slot) + a, 0, '1, $sformatf("slot %0d", slot));
  for (int e = 0; e < EDGES_MAX; e++) begin
    reg_expect(REG_TRELLIS_OUTER + 12'(4 * e), 0, '1, "TRELLIS_OUTER");
    reg_expect(REG_TRELLIS_INNER + 12'(4 * e), 0, '1, "TRELLIS_INNER");
  end
  for (logic [11:0] a = REG_TABLE_CFG; a <= REG_TABLE_STATUS; a += 4) reg_expect(a, 0, '1, "table control");
  for (int i = 0; i < STAT_COUNT; i++) if (i != STAT_UNMAPPED) reg_expect(REG_STAT_BASE + 12'(4 * i), 0, '1, "statistics");
  for (logic [11:0] a = REG_ERR_INFO; a <= REG_ERR_POP; a += 4) reg_expect(a, 0, '1, "error log");
  if (irq !== 1'b0) fail("irq high after reset");

  note("read-write registers and reserved bits");
  reg_write(REG_SQ_SIZE, 32'hffff_ffff);
  reg_expect(REG_SQ_SIZE, 32'hf, '1, "SQ_SIZE");
  reg_write(REG_CQ_SIZE, 32'hffff_ffff);
  reg_expect(REG_CQ_SIZE, 32'hf, '1, "CQ_SIZE");
  begin
    logic [11:0] address[$] = '{
        REG_IRQ_ENABLE,
        REG_SQ_BASE_LO,
        REG_SQ_BASE_HI,
        REG_CQ_BASE_LO,
        REG_CQ_BASE_HI,
        REG_RX_CHAN,
        REG_RX_SLOT,
        REG_MARKER_LO,
        REG_MARKER_HI,
        REG_SYNC_THRESH,
        REG_FLYWHEEL,
        REG_TABLE_CFG,
        REG_CHAN_THRESH,
        REG_SQ_TAIL,
        REG_CQ_HEAD
    };
    logic [31:0] mask[$] = '{
        32'h1f,
        32'hffff_ffe0,
        '1,
        32'hffff_fff0,
        '1,
        32'hff03,
        32'h3,
        '1,
        '1,
        32'h0fff_0fff,
        32'hf,
        32'h77,
        32'hfff,
        32'h7fff,
        32'h7fff
    };
    for (int i = 0; i < address.size(); i++) begin
      logic [31:0] ones = (i >= 13) ? 32'h7fff : 32'hffff_ffff;
      reg_write(address[i], ones);
      reg_expect(address[i], mask[i], '1, $sformatf("ones in 0x%03h", address[i]));
      reg_write(address[i], 32'h0);
      reg_expect(address[i], 32'h0, '1, $sformatf("zero in 0x%03h", address[i]));
    end
  end
  begin
    logic [31:0] mask[9] = '{32'h3fff, 32'hffff_000f, 32'h7fff, 32'h7fff, 32'h3, '1, 32'h31f, 32'h0, 32'h0};
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      logic [11:0] base = REG_SLOT_BASE + REG_SLOT_STRIDE * 12'(slot);
      for (int i = 0; i < 7; i++) begin
        reg_write(base + 12'(4 * i), 32'hffff_ffff);
        reg_expect(base + 12'(4 * i), mask[i], '1, $sformatf("slot %0d field %0d", slot, i));
        reg_write(base + 12'(4 * i), 32'h0);
      end
      reg_expect(base + SLOT_STATUS, 0, '1, "slot status after field writes");
    end
  end
  for (int e = 0; e < EDGES_MAX; e++) begin
    reg_write(REG_TRELLIS_OUTER + 12'(4 * e), 32'hffff_ffff);
    reg_expect(REG_TRELLIS_OUTER + 12'(4 * e), 32'h7ff, '1, "TRELLIS_OUTER ones");
    reg_write(REG_TRELLIS_OUTER + 12'(4 * e), 32'h0);
    reg_write(REG_TRELLIS_INNER + 12'(4 * e), 32'h0000_0555 + 32'(e));
    reg_expect(REG_TRELLIS_INNER + 12'(4 * e), 32'h0000_0555 + 32'(e), '1, "TRELLIS_INNER pattern");
    reg_write(REG_TRELLIS_INNER + 12'(4 * e), 32'h0);
  end
  reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
  reg_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after W1C of zeros");
  reg_write(REG_STAT_BASE, 32'h1234);
  reg_expect(REG_STAT_BASE, 0, '1, "STAT_OK after a write");

  note("write-only registers read 0");
  begin
    logic [11:0] address[$] = '{REG_ABORT, REG_HALT_CLEAR, REG_TABLE_COMMIT, REG_ERR_POP, REG_SLOT_BASE + SLOT_COMMIT};
    foreach (address[i]) begin
      apb.read(address[i], data, slverr);
      if (slverr || data != 0) fail($sformatf("write-only 0x%03h reads 0x%08h, error %0d", address[i], data, slverr));
    end
  end
  reg_write(REG_HALT_CLEAR, 32'h1);
  reg_expect(REG_STATUS, 0, '1, "STATUS after HALT_CLEAR while not halted");
  reg_write(REG_ABORT, ABORT_VALID);
  reg_expect(REG_STATUS, 0, '1, "STATUS after ABORT with no job");

  note("unmapped and unaligned addresses");
  holes = '{
      12'h01C,
      12'h034,
      12'h038,
      12'h054,
      12'h060,
      12'h09C,
      12'h0FC,
      12'h124,
      12'h13C,
      12'h310,
      12'h30C,
      12'h3FC,
      12'h41C,
      12'h440,
      12'h498,
      12'h4FC,
      12'h800,
      12'hFFC,
      12'h001,
      12'h002,
      12'h003,
      12'h006,
      12'h10B
  };
  foreach (holes[i]) begin
    apb.read(holes[i], data, slverr);
    if (!slverr || data != 0) fail($sformatf("read of 0x%03h: error %0d, data 0x%08h", holes[i], slverr, data));
    apb.expect_slverr(1'b1, holes[i], 32'hffff_ffff);
  end
  apb.read(12'h006, data, slverr);
  apb.expect_slverr(1'b1, REG_CTRL + 12'h1, 32'h3);
  reg_expect(REG_CTRL, 0, '1, "CTRL after unaligned write");

  note("writes to read-only registers");
  ro_regs = '{
      REG_ID,
      REG_STATUS,
      REG_SQ_HEAD,
      REG_CQ_TAIL,
      REG_SLOT_BASE + SLOT_STATUS,
      REG_TABLE_STATUS,
      REG_ERR_INFO,
      REG_ERR_TAG,
      REG_ERR_ADDR_LO,
      REG_ERR_ADDR_HI,
      REG_ERR_COUNT
  };
  foreach (ro_regs[i]) apb.expect_slverr(1'b1, ro_regs[i], 32'hffff_ffff);
  reg_expect(REG_ID, ID_RELEASE | 32'(STEPS << 4) | 32'(S), '1, "ID after write");
  reg_expect(REG_SQ_HEAD, 0, '1, "SQ_HEAD after write");
  reg_expect(REG_CQ_TAIL, 0, '1, "CQ_TAIL after write");

  note("partial writes");
  apb.write_strobe(REG_IRQ_ENABLE, 32'h1f, 4'b0001, slverr);
  if (!slverr) fail("partial write to IRQ_ENABLE completed without PSLVERR");
  reg_expect(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE after partial write");
  apb.write_strobe(REG_MARKER_LO, 32'hffff_ffff, 4'b0000, slverr);
  if (!slverr) fail("write with no strobes completed without PSLVERR");

  note("ring indices and ring setup while enabled");
  reg_write(REG_SQ_SIZE, 32'h2);
  reg_write(REG_CQ_SIZE, 32'h2);
  apb.expect_slverr(1'b1, REG_SQ_TAIL, 32'h4);
  apb.expect_slverr(1'b1, REG_CQ_HEAD, 32'h4);
  reg_expect(REG_SQ_TAIL, 0, '1, "SQ_TAIL after an index past the ring");
  reg_write(REG_CTRL, CTRL_ENABLE);
  apb.expect_slverr(1'b1, REG_SQ_BASE_LO, 32'h100);
  apb.expect_slverr(1'b1, REG_CQ_SIZE, 32'h3);
  reg_expect(REG_CQ_SIZE, 32'h2, '1, "CQ_SIZE after write while enabled");
  reg_write(REG_CTRL, 0);

  note("receive settings while the receive path is enabled");
  reg_write(REG_CTRL, CTRL_RX_ENABLE);
  apb.expect_slverr(1'b1, REG_RX_SLOT, 32'h1);
  apb.expect_slverr(1'b1, REG_MARKER_LO, 32'h1);
  apb.expect_slverr(1'b1, REG_MARKER_HI, 32'h1);
  apb.expect_slverr(1'b1, REG_SYNC_THRESH, 32'h1);
  apb.expect_slverr(1'b1, REG_FLYWHEEL, 32'h1);
  apb.expect_slverr(1'b1, REG_CHAN_THRESH, 32'h1);
  reg_write(REG_RX_CHAN, 32'h0000_8803);
  reg_write(REG_CTRL, 0);
  reg_expect(REG_RX_SLOT, 0, '1, "RX_SLOT after refused write");
  reg_expect(REG_FLYWHEEL, 32'h0, '1, "FLYWHEEL after refused write");
  reg_expect(REG_CHAN_THRESH, 32'h0, '1, "CHAN_THRESH after refused write");
  if (s_a_tready || s_b_tready) fail("stream ready with no committed receive slot");

  note("table commit of an empty table");
  reg_write(REG_TABLE_COMMIT, 32'h3);
  reg_poll(REG_TABLE_STATUS, 32'h30, 32'h0, 100_000, "table commit");
  reg_expect(REG_TABLE_STATUS, 32'h0, 32'h3, "empty tables invalid");
endtask

// Each descriptor check, with its error log code
task automatic test_desc_err();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);
  slot_t bad_k = make_slot(128, 1, 16'h3, 1);
  slot_t odd_n = make_slot(66, 2, 16'h7, 1);
  job_t job;
  logic [63:0] words[$];
  bit frame[$];
  logic [7:0] codes[$];
  int unsigned frames_before;
  logic [10:0] rows[$];

  bring_up(cfg);
  bad_k.k = 32;
  program_slot(2, bad_k, 1'b0);
  program_slot(3, odd_n, 1'b1, 1'b0);

  note("opcode, slot, iteration limit and alignment");
  job = bad_job(8'h00);
  post(job);
  codes.push_back(DESC_CODE_OPCODE);
  job = bad_job(8'h03);
  post(job);
  codes.push_back(DESC_CODE_OPCODE);
  job = bad_job(OP_DECODE);
  job.slot = 1;
  post(job);
  codes.push_back(DESC_CODE_SLOT);
  job = bad_job(OP_DECODE);
  job.max_iter = 0;
  post(job);
  codes.push_back(DESC_CODE_MAX_ITER);
  reap(4);
  foreach (codes[i]) expect_error(ERR_SRC_DESC, codes[i], jobs[i].index, SQ_BASE + 64'(32 * jobs[i].index));
  codes.delete();

  job = bad_job(OP_DECODE);
  job.max_iter = 17;
  post(job);
  codes.push_back(DESC_CODE_MAX_ITER);
  job = bad_job(OP_DECODE);
  job.out_addr += 4;
  post(job);
  codes.push_back(DESC_CODE_ALIGN);
  job = bad_job(OP_ENCODE);
  job.in_addr += 4;
  post(job);
  codes.push_back(DESC_CODE_ALIGN);
  job = bad_job(OP_DECODE);
  job.slot = 2;
  post(job);
  codes.push_back(DESC_CODE_SLOT);
  reap(4);
  foreach (codes[i]) expect_error(ERR_SRC_DESC, codes[i], jobs[4+i].index, SQ_BASE + 64'(32 * jobs[4+i].index));
  codes.delete();

  note("S does not divide N");
  job = bad_job(OP_DECODE);
  job.slot = 3;
  post(job);
  codes.push_back(DESC_CODE_S_DIVIDES_N);
  job = bad_job(OP_ENCODE);
  job.slot = 3;
  post(job);
  codes.push_back(DESC_CODE_S_DIVIDES_N);
  reap(2);
  foreach (codes[i]) expect_error(ERR_SRC_DESC, codes[i], jobs[8+i].index, SQ_BASE + 64'(32 * jobs[8+i].index));
  codes.delete();

  note("ENCODE ignores max_iter");
  frames_before = sink.frames();
  job = encode_job(words);
  job.max_iter = 0;
  post(job);
  reap(1);
  encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
  check_frame(frames_before, frame, 1'b0, "encode with max_iter 0");

  note("invalid outer and inner tables");
  read_table("trellis_outer_invalid.hex", rows);
  load_tables(rows, 2, inner_rows, 1, 1'b0, 1'b1);
  job = bad_job(OP_DECODE);
  post(job);
  job = bad_job(OP_ENCODE);
  post(job);
  reap(2);
  expect_error(ERR_SRC_DESC, DESC_CODE_OUTER, jobs[11].index, SQ_BASE + 64'(32 * jobs[11].index));
  expect_error(ERR_SRC_DESC, DESC_CODE_OUTER, jobs[12].index, SQ_BASE + 64'(32 * jobs[12].index));
  rows = inner_rows;
  rows[1][1] = 1'b1;
  load_tables(outer_rows, 2, rows, 1, 1'b1, 1'b0);
  job = bad_job(OP_DECODE);
  post(job);
  reap(1);
  expect_error(ERR_SRC_DESC, DESC_CODE_INNER, jobs[13].index, SQ_BASE + 64'(32 * jobs[13].index));

  note("valid tables again, then an ENCODE completes");
  load_tables(outer_rows, 2, inner_rows, 1);
  frames_before = sink.frames();
  job = encode_job(words);
  post(job);
  reap(1);
  encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
  check_frame(frames_before, frame, 1'b0, "encode after table reload");

  reg_expect(REG_STAT_BASE + 12'h18, 13, '1, "STAT_DESC_ERR");
  reg_expect(REG_STAT_BASE, 2, '1, "STAT_OK");
endtask

// Completion ring full: no overwrite, progress once CQ_HEAD moves
task automatic test_cq_full();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);
  logic [31:0] value;
  error_entry_t entry;
  int unsigned level;

  bring_up(cfg, 4, 2);
  for (int i = 0; i < 6; i++) begin
    job_t job = bad_job(8'h00);
    post(job, 1'b0);
  end
  ring_tail();
  wait_cycles(4000);
  reg_expect(REG_CQ_TAIL, 3, '1, "CQ_TAIL with the ring full");
  reg_expect(REG_SQ_HEAD, 3, '1, "SQ_HEAD with the ring full");
  if (cq_written != 3) fail($sformatf("%0d completions written into a ring of 4", cq_written));

  note("free one entry");
  reap(1);
  wait_cycles(2000);
  reg_expect(REG_CQ_TAIL, 0, '1, "CQ_TAIL after one entry freed");
  reg_expect(REG_SQ_HEAD, 4, '1, "SQ_HEAD after one entry freed");
  reap(5);

  note("error log overflow");
  reg_read(REG_ERR_COUNT, value);
  if (value[2:0] != 4 || value[31:16] != 2) fail($sformatf("ERR_COUNT 0x%08h, expected level 4 and 2 dropped", value));
  for (int i = 0; i < 4; i++) expect_error(ERR_SRC_DESC, DESC_CODE_OPCODE, i, SQ_BASE + 64'(32 * i));
  reg_expect(REG_ERR_COUNT, 32'h0002_0000, '1, "ERR_COUNT after pops");
  reg_write(REG_ERR_POP, 32'h2);
  reg_expect(REG_ERR_COUNT, 0, '1, "ERR_COUNT after CLEAR_DROPPED");
  reg_expect(REG_IRQ_STATUS, 32'h3, 32'h3, "IRQ_STATUS CPL and ERR");
  if (irq !== 1'b1) fail("irq low with CPL and ERR pending and enabled");
  reg_write(REG_IRQ_STATUS, 32'h1f);
  reg_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after clear");
  if (irq !== 1'b0) fail("irq high after IRQ_STATUS cleared");
endtask

// Error responses on descriptor reads
task automatic test_bus_err_desc();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);
  logic [63:0] words[$];
  job_t job;
  logic [1:0] responses[2] = '{AXI_RESP_SLVERR, AXI_RESP_DECERR};

  bring_up(cfg);
  fast_memory();
  job = bad_job(8'h00);
  post(job);
  reap(1);
  expect_error(ERR_SRC_DESC, DESC_CODE_OPCODE, 0, SQ_BASE);
  foreach (responses[r]) begin
    int unsigned serial = jobs.size();
    logic [63:0] entry = SQ_BASE + 64'(32 * sq_tail);
    mem.inject_error(1'b0, entry, entry + 31, responses[r], 1);
    job = encode_job(words);
    job.tag_zero = 1'b1;
    expect_status(job, ST_BUS_ERR);
    post(job, 1'b0);
    job = bad_job(8'h00);
    post(job);
    wait_done(serial + 1);
    check_recovery($sformatf("descriptor read error %0d", responses[r]), mem.last_injected_cycle, serial);
    reap(2);
    expect_error(ERR_SRC_BUS, {2'b00, BUS_KIND_DESC, 2'b00, responses[r]}, jobs[serial].index, entry);
    expect_error(ERR_SRC_DESC, DESC_CODE_OPCODE, jobs[serial+1].index, entry + 32);
    mem.clear_errors();
  end
endtask

// Error responses on data reads, data writes and decoded data
task automatic test_bus_err_data();
  slot_t cfg = make_slot(512, 1, 16'h3, 1);
  logic [63:0] words[$];
  job_t job;
  int unsigned serial;
  int unsigned frames_before;

  bring_up(cfg);
  fast_memory();
  start_rx(6);

  note("decode with an error on its data write");
  job = decode_job(2);
  post(job);
  serial = jobs.size();
  job = decode_job(2);
  expect_status(job, ST_BUS_ERR);
  job.check_iters = 1'b0;
  mem.inject_error(1'b1, job.out_addr, job.out_addr + 64'(8 * data_words(0)) - 1, AXI_RESP_SLVERR, 1);
  post(job);
  job = bad_job(8'h00);
  post(job);
  wait_done(serial + 1);
  check_recovery("data write error", mem.last_injected_cycle, serial);
  reap(3);
  expect_error(ERR_SRC_BUS, {2'b00, BUS_KIND_WRITE, 2'b00, AXI_RESP_SLVERR}, jobs[serial].index,
               mem.last_injected_addr);
  expect_error(ERR_SRC_DESC, DESC_CODE_OPCODE, jobs[serial+1].index, SQ_BASE + 64'(32 * jobs[serial+1].index));
  mem.clear_errors();

  note("encode with an error on its data read");
  frames_before = sink.frames();
  serial = jobs.size();
  job = encode_job(words);
  expect_status(job, ST_BUS_ERR);
  mem.inject_error(1'b0, job.in_addr, job.in_addr + 7, AXI_RESP_DECERR, 1);
  post(job);
  job = bad_job(8'h00);
  post(job);
  wait_done(serial + 1);
  check_recovery("data read error", mem.last_injected_cycle, serial);
  reap(2);
  expect_error(ERR_SRC_BUS, {2'b00, BUS_KIND_READ, 2'b00, AXI_RESP_DECERR}, jobs[serial].index, job.in_addr, 1'b0);
  if (sink.frames() > frames_before && !sink.frame_error[frames_before])
    fail("encode frame after a read error ended without the error flag");
  mem.clear_errors();
  while (1) begin
    error_entry_t entry;
    int unsigned  level;
    reg_read(REG_ERR_COUNT, entry.tag);
    if (entry.tag[2:0] == 0) break;
    pop_error(entry, level);
  end

  note("a decode after the errors");
  job = decode_job(2);
  post(job);
  reap(1);
endtask

// Error response on a completion write: log, halt, rewrite after HALT_CLEAR, order kept
task automatic test_bus_err_cpl();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);
  logic [63:0] words[$];
  bit frame[$];
  job_t job;
  logic [31:0] value;
  int unsigned frames_before;

  bring_up(cfg);
  mem.write_latency = 150;
  note("write responses take 150 cycles");
  reg_write(REG_HALT_CLEAR, 32'h1);
  mem.inject_error(1'b1, CQ_BASE + 16, CQ_BASE + 31, AXI_RESP_SLVERR, 1);
  job = bad_job(8'h00);
  post(job, 1'b0);
  job = bad_job(8'h00);
  post(job, 1'b0);
  job = bad_job(8'h05);
  post(job, 1'b0);
  frames_before = sink.frames();
  job = encode_job(words);
  post(job, 1'b0);
  ring_tail();

  reg_poll(REG_STATUS, 32'h2, 32'h2, 5000, "halt after completion write error");
  reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "IRQ_STATUS.HALT");
  if (irq !== 1'b1) fail("irq low while halted");
  reg_expect(REG_CQ_TAIL, 1, '1, "CQ_TAIL while halted");
  reg_expect(REG_SQ_HEAD, 2, '1, "SQ_HEAD while halted");
  wait_cycles(2000);
  reg_expect(REG_SQ_HEAD, 2, '1, "SQ_HEAD still halted");
  reap(1);
  expect_error(ERR_SRC_DESC, DESC_CODE_OPCODE, 0, SQ_BASE);
  expect_error(ERR_SRC_DESC, DESC_CODE_OPCODE, 1, SQ_BASE + 32);
  expect_error(ERR_SRC_CPL_WRITE, ST_DESC_ERR, 1, CQ_BASE + 16);

  note("release the halt");
  mem.clear_errors();
  reg_write(REG_IRQ_STATUS, 32'h1f);
  reg_write(REG_HALT_CLEAR, 32'h1);
  reap(3);
  reg_expect(REG_STATUS, 0, 32'h2, "STATUS.HALTED after release");
  encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
  check_frame(frames_before, frame, 1'b0, "encode after the halt");
  if (cpl_failures != 1) fail($sformatf("%0d completion write errors seen, expected 1", cpl_failures));
endtask

// Abort mid-decode, mid-encode, with the wrong index and with no job
task automatic test_abort();
  slot_t cfg = make_slot(1024, 1, 16'h3, 1);
  logic [63:0] words[$];
  job_t job;
  longint unsigned abort_cycle;
  int unsigned serial;
  int unsigned frames_before;

  bring_up(cfg);
  fast_memory();
  start_rx(7);

  note("abort mid-decode");
  job = decode_job(16);
  expect_status(job, ST_ABORTED);
  job.check_iters = 1'b0;
  post(job);
  job = bad_job(8'h00);
  post(job);
  wait_fetch(0);
  wait_cycles(3000);
  abort_job(0);
  abort_cycle = cycle;
  wait_done(1);
  check_recovery("abort mid-decode", abort_cycle, 0);
  reap(2);

  note("abort mid-encode");
  serial = jobs.size();
  frames_before = sink.frames();
  job = encode_job(words);
  expect_status(job, ST_ABORTED);
  post(job);
  job = bad_job(8'h00);
  post(job);
  wait_fetch(serial);
  while (sink.bits.size() < sink.frame_start(frames_before) + 200) @(posedge clk);
  abort_job(jobs[serial].index);
  abort_cycle = cycle;
  wait_done(serial + 1);
  check_recovery("abort mid-encode", abort_cycle, serial);
  reap(2);
  if (sink.frames() <= frames_before) fail("aborted encode frame not ended with tlast");
  else if (!sink.frame_error[frames_before]) fail("aborted encode frame ended without the error flag");
  else if (sink.last_cycle[frames_before] > abort_cycle + RECOVERY_LIMIT) fail("aborted encode frame ended late");

  note("abort writes that must have no effect");
  serial = jobs.size();
  job = decode_job(3);
  post(job);
  job = decode_job(2);
  post(job);
  wait_fetch(serial);
  wait_cycles(500);
  abort_job(jobs[serial].index, 1'b0);
  abort_job(jobs[serial+1].index);
  abort_job((jobs[serial].index + 5) % 16);
  reap(2);
  wait_cycles(200);
  abort_job(jobs[serial+1].index + 1);
  serial = jobs.size();
  job = decode_job(1);
  post(job);
  reap(1);
endtask

// Abort arriving during a completion write hits neither that job nor the next
task automatic test_abort_late();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  job_t job;
  int unsigned serial;

  bring_up(cfg);
  start_rx(7);
  for (int round = 0; round < 2; round++) begin
    serial = jobs.size();
    job = decode_job(2);
    post(job);
    job = decode_job(2);
    post(job);
    while (cpl_aw_cycles.size() <= serial) @(posedge clk);
    abort_job(round == 0 ? jobs[serial].index : jobs[serial+1].index);
    note($sformatf(
         "abort of job %0d written %0d cycles after the completion write started",
         round == 0 ? jobs[serial].index : jobs[serial+1].index,
         cycle - cpl_aw_cycles[serial]
         ));
    reap(2);
  end
endtask

// A frame of erasures decodes to CRC_FAIL
task automatic test_erasure_frame();
  slot_t cfg = make_slot(256, 1, 16'h3, 2);
  job_t  job;

  bring_up(cfg);
  start_rx(6, 1'b1);
  job = decode_job(3, 2'b01);
  expect_status(job, ST_CRC_FAIL);
  job.check_iters = 1'b1;
  job.iters = 3;
  post(job);
  job = decode_job(4, 2'b11);
  expect_status(job, ST_CRC_FAIL);
  post(job);
  job = decode_job(2, 2'b00);
  expect_status(job, ST_CRC_FAIL);
  post(job);
  reap(3);
endtask

// Slot commit between frame capture and the job check
task automatic test_desc_err_gen();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  logic [31:0] frames;
  job_t job;
  int unsigned pushed = 0;

  bring_up(cfg);
  enable(1'b0, 1'b0);
  setup_rx_generated(0);
  enable(1'b1, 1'b1);
  do begin
    push_random_frame(slot_n(0));
    pushed++;
    src_a.wait_empty();
    wait_cycles(300);
    reg_read(REG_STAT_FRAMES, frames);
  end while (frames == 0 && pushed < 4);
  note($sformatf("%0d frames captured after %0d sent", frames, pushed));
  if (frames == 0) fail("no frame captured");

  // Commit a new K, because only a new frame shape retires the captured frames
  program_slot(0, make_slot(264, 1, 16'h3, 1));
  for (int i = 0; i < int'(frames); i++) begin
    job = decode_job(2);
    expect_status(job, ST_DESC_ERR);
    post(job);
  end
  reap(frames);
  for (int i = 0; i < int'(frames); i++)
    expect_error(ERR_SRC_DESC, DESC_CODE_FRAME, jobs[i].index, SQ_BASE + 64'(32 * jobs[i].index));

  // The frame in capture during the commit may carry either generation
  note("frames after the commit decode");
  for (int i = 0; i < 3; i++) push_random_frame(slot_n(0));
  job = decode_job(2);
  allow_status(job, ST_DESC_ERR);
  job.check_iters = 1'b0;
  post(job);
  job = decode_job(2);
  post(job);
  reap(2);
endtask

// Table commit while jobs run takes effect only between jobs
task automatic test_table_commit();
  slot_t cfg = make_slot(2048, 1, 16'h3, 2);
  logic [63:0] words[$];
  logic [10:0] new_inner[$];
  logic [10:0] msb_outer[$];
  bit frame[$];
  job_t job;
  int unsigned frames_before;
  int unsigned serial;
  bit slverr;

  bring_up(cfg);
  new_inner = inner_rows;
  foreach (new_inner[e]) new_inner[e][2] = ~new_inner[e][2];

  note("inner table commit during an encode");
  frames_before = sink.frames();
  job = encode_job(words);
  post(job);
  wait_fetch(0);
  foreach (new_inner[e]) reg_write(REG_TRELLIS_INNER + 12'(4 * e), 32'(new_inner[e]));
  reg_write(REG_TABLE_COMMIT, 32'h2);
  reg_expect(REG_TABLE_STATUS, 32'h23, 32'h33, "TABLE_STATUS with the inner commit pending");
  reg_expect(REG_STATUS, 32'h81, 32'hc1, "STATUS with the inner commit pending");
  apb.expect_slverr(1'b1, REG_TRELLIS_INNER, 32'h0);
  apb.expect_slverr(1'b1, REG_TABLE_CFG, 32'h12);
  apb.expect_slverr(1'b1, REG_TABLE_COMMIT, 32'h2);
  reap(1);
  reg_poll(REG_TABLE_STATUS, 32'h30, 32'h0, 1000, "inner commit after the job");
  reg_expect(REG_TABLE_STATUS, 32'h3, 32'h3, "tables valid");
  encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
  check_frame(frames_before, frame, 1'b0, "encode running during the commit");
  job = encode_job(words);
  post(job);
  reap(1);
  encode_frame(slots[0], words, outer_rows, 2, new_inner, 1, TB_MARKER, frame);
  check_frame(frames_before + 1, frame, 1'b0, "encode after the commit");
  inner_rows = new_inner;

  note("outer table commit in the other numbering during a decode");
  read_table("trellis_outer_7_5_msb.hex", msb_outer);
  start_rx(3);
  serial = jobs.size();
  job = decode_job(4);
  post(job);
  wait_fetch(serial);
  wait_cycles(200);
  foreach (msb_outer[e]) reg_write(REG_TRELLIS_OUTER + 12'(4 * e), 32'(msb_outer[e]));
  reg_write(REG_TABLE_COMMIT, 32'h1);
  reg_expect(REG_TABLE_STATUS, 32'h13, 32'h33, "TABLE_STATUS with the outer commit pending");
  reap(1);
  reg_poll(REG_TABLE_STATUS, 32'h30, 32'h0, 1000, "outer commit after the job");
  reg_expect(REG_TABLE_STATUS, 32'h3, 32'h3, "tables valid after the MSB-form commit");

  note("encode with the MSB-form outer table gives the same frame");
  frames_before = sink.frames();
  job = encode_job(words);
  post(job);
  reap(1);
  encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
  check_frame(frames_before, frame, 1'b0, "encode after the MSB-form commit");
endtask

// Reset with an APB access and a stream symbol in the first cycle after it
task automatic test_reset_first_cycle();
  logic [31:0] data;
  bit slverr;
  logic [11:0] address[3] = '{REG_ID, REG_SYNC_THRESH, REG_IRQ_ENABLE};
  logic [31:0] expected[3] = '{ID_RELEASE | 32'(STEPS << 4) | 32'(S), 32'h00C0_0140, 32'h0};

  src_a.hold_in_reset = 1'b1;
  src_b.hold_in_reset = 1'b1;
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 8; i++) begin
      src_a.push(6'sd5, 1'b0);
      src_b.push(-6'sd5, 1'b0);
    end
    rst_n <= 1'b0;
    wait_cycles(12);
    clear_scoreboard();
    if (src_a.sent != 0 || src_b.sent != 0) fail("stream symbol taken during reset");
    rst_n <= 1'b1;
    if (round < 3) begin
      apb.read(address[round], data, slverr);
      if (slverr || data != expected[round] || apb.last_wait != 1)
        fail($sformatf(
             "first-cycle read of 0x%03h: 0x%08h, error %0d, %0d access cycles",
             address[round],
             data,
             slverr,
             apb.last_wait
             ));
      else note($sformatf("first-cycle read of 0x%03h returned 0x%08h", address[round], data));
    end else begin
      apb.write(REG_IRQ_ENABLE, 32'h1f, slverr);
      if (slverr || apb.last_wait != 1) fail("first-cycle write not completed normally");
      reg_expect(REG_IRQ_ENABLE, 32'h1f, '1, "IRQ_ENABLE written in the first cycle");
    end
    if (src_a.sent != 0 || src_b.sent != 0) fail("stream symbol taken in the first cycle after reset");
    wait_cycles(20);
    if (src_a.sent != 0 || src_b.sent != 0) fail("stream symbol taken with the receive path disabled");
  end
  src_a.flush();
  src_b.flush();
  src_a.hold_in_reset = 1'b0;
  src_b.hold_in_reset = 1'b0;
endtask

// Reset in mid-traffic, then a full bring-up runs again
task automatic test_reset_mid();
  slot_t cfg = make_slot(512, 1, 16'h3, 1);
  logic [63:0] words[$];
  bit frame[$];
  job_t job;
  logic [31:0] data;
  bit slverr;
  int unsigned frames_before;

  for (int round = 0; round < 2; round++) begin
    bring_up(cfg);
    start_rx(4);
    job = decode_job(16);
    post(job);
    job = decode_job(16);
    post(job);
    if (round == 0) begin
      wait_fetch(0);
      wait_cycles(1500);
    end else begin
      while (!(m_axi_awvalid && m_axi_awready && !in_cq(m_axi_awaddr)) && cycle < max_cycles) @(posedge clk);
      wait_cycles(3);
    end
    note($sformatf(
         "reset with %0d symbols sent, %0d reads and %0d writes outstanding",
         src_a.sent,
         mem.read_outstanding,
         mem.write_outstanding
         ));
    rst_n <= 1'b0;
    wait_cycles(8);
    src_a.flush();
    src_b.flush();
    clear_scoreboard();
    rst_n <= 1'b1;
    apb.read(REG_CTRL, data, slverr);
    if (slverr || data != 0 || apb.last_wait != 1) fail("first-cycle read of CTRL after reset mid-traffic");
    reg_expect(REG_STATUS, 0, '1, "STATUS after reset");
    reg_expect(REG_SQ_HEAD, 0, '1, "SQ_HEAD after reset");
    reg_expect(REG_CQ_TAIL, 0, '1, "CQ_TAIL after reset");
    reg_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after reset");
    reg_expect(REG_ERR_COUNT, 0, '1, "ERR_COUNT after reset");
    reg_expect(REG_TABLE_STATUS, 0, '1, "TABLE_STATUS after reset");
    reg_expect(REG_SLOT_BASE + SLOT_STATUS, 0, '1, "SLOT_STATUS after reset");
    reg_expect(REG_STAT_FRAMES, 0, '1, "STAT_FRAMES after reset");
    reg_expect(REG_RX_CHAN, 32'h8801, '1, "RX_CHAN after reset");
  end

  note("bring-up after reset");
  bring_up(cfg);
  start_rx(4);
  job = decode_job(3);
  post(job);
  frames_before = sink.frames();
  job = encode_job(words);
  post(job);
  reap(2);
  encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
  check_frame(frames_before, frame, 1'b0, "encode after reset");
endtask

// Wait for back-to-back jobs. A job is timed from its descriptor fetch to its completion write when its frame
// was captured before the job ahead of it completed, so that it never waits for its frame.
bit latency_timed[$];

task automatic wait_back_to_back(int unsigned count);
  latency_timed = {};
  latency_timed.push_back(1'b0);
  for (int i = 0; i < int'(count); i++) begin
    if (i + 1 < int'(count)) begin
      wait_frames(i + 2, "frame of the next job");
      latency_timed.push_back(jobs[i].done_cycle == 0);
    end
    wait_done(i, 400_000);
    note($sformatf("job %0d done, fetched at %0d, completion written at %0d", i, jobs[i].fetch_cycle,
                   jobs[i].done_cycle));
  end
endtask

// Print the latency of every timed job
task automatic report_latency(int unsigned count);
  int unsigned timed = 0;
  for (int i = 0; i < int'(count); i++) begin
    if (latency_timed[i]) begin
      $display("latency: job %0d, %0d cycles from descriptor fetch to completion write", i,
               jobs[i].done_cycle - jobs[i].fetch_cycle);
      timed++;
    end
  end
  if (timed == 0) note("latency: no job had its frame before the job ahead of it completed, none timed");
endtask

// Back-to-back decodes at K = 8192, rate 1/2, exactly 8 iterations
task automatic test_throughput();
  slot_t cfg = make_slot(8192, 1, 16'h3, 2);
  int unsigned count = (S >= 8) ? 4 : 3;
  real target = (S >= 8) ? 18.0 : 4.8;
  real cycles_per_job;
  real mbits;
  job_t job;

  bring_up(cfg);
  fast_memory();
  mem.read_latency  = 40;
  mem.write_latency = 40;
  start_rx(count + 2);
  for (int i = 0; i < int'(count); i++) begin
    job = decode_job(8);
    post(job, 1'b0);
  end
  ring_tail();
  wait_back_to_back(count);
  reap(count);
  report_latency(count);
  cycles_per_job = real'(jobs[count-1].done_cycle - jobs[0].done_cycle) / real'(count - 1);
  mbits = real'(cfg.k) * 64.0 / cycles_per_job;
  $display("throughput: %0.0f cycles per job, %0.2f Mbit/s at 64 MHz, target %0.1f Mbit/s", cycles_per_job, mbits,
           target);
  if (mbits < target) fail($sformatf("throughput %0.2f Mbit/s below the target %0.1f", mbits, target));
endtask

// Parity errors through the RAM model's bit-flip hook
localparam string PARITY_CASE = "stop_limit";
localparam int unsigned INNER_WARMUP = 32;

// Pick an E_o2i word that the inner half first reads about this many steps in, so a flip shortly before the half
// starts still lands ahead of the read
localparam int unsigned O2I_READ_STEP = 48;

// Flip this many cycles ahead of the last data write of a two-iteration run, which is late in the outer half of
// iteration 2 and after the chosen word has been written
localparam longint unsigned FLIP_LEAD = 48;

// One stored bit of a RAM array
typedef struct {
  mem_id_e memory;
  int unsigned buffer;
  int unsigned bank;
  int unsigned word;
  int unsigned position;
} stored_bit_t;

event flip_now;
stored_bit_t flip_requests[$];
stored_bit_t flip_pending[$];
stored_bit_t flip_watch[$];
longint unsigned flip_applied_cycle;
longint unsigned flip_read_cycle;
logic [1:0] flip_read_ports;
longint unsigned data_write_cycle[int unsigned];
int unsigned data_write_count[int unsigned];

// Read of one RAM word, as one port shows it
function automatic bit word_read(logic req, logic we, longint unsigned addr, int unsigned word);
  return req && !we && addr == longint'(word);
endfunction

// Array word and stored bit of a flip. Tests name a frame-buffer symbol by its offset, as the error log does, and a
// frame-buffer word holds STEPS symbols, so offset a is in word a / STEPS, lane a % STEPS. The parity bits of the
// lanes follow the data bits of all lanes.
function automatic stored_bit_t array_bit(stored_bit_t target);
  stored_bit_t stored = target;
  if (target.memory == MEM_FRAME) begin
    int unsigned lane = target.word % STEPS;
    stored.word = target.word / STEPS;
    stored.position = (target.position < LLR_W) ? lane * LLR_W + target.position : STEPS * LLR_W + lane;
  end
  return stored;
endfunction

// Every hierarchical path into a RAM array of the design is in this block. A path into a generate block needs a
// constant index, so each bank applies its own requests from a branch of its own, and the encoder's single array
// takes bank 0. The gate-level netlist has no RAM hierarchy, so the parity tests do not run on it.
`ifndef RSC_GATE_LEVEL
for (genvar t = 0; t < S; t++) begin : g_flip
  int unsigned applied = 0;
  always @(flip_now) begin
    for (; applied < flip_requests.size(); applied++) begin
      automatic stored_bit_t request = array_bit(flip_requests[applied]);
      if (request.bank == t) begin
        case (request.memory)
          MEM_FRAME:
          if (request.buffer == 0) dut.u_llr_store.g_buf[0].g_bank[t].u_ram.flip_bit(request.word, request.position);
          else dut.u_llr_store.g_buf[1].g_bank[t].u_ram.flip_bit(request.word, request.position);
          MEM_EXT_O2I: dut.u_decoder.u_e_o2i.g_bank[t].u_ram.flip_bit(request.word, request.position);
          MEM_EXT_I2O: dut.u_decoder.u_e_i2o.g_bank[t].u_ram.flip_bit(request.word, request.position);
          MEM_DECISION:
          if (request.buffer == 0)
            dut.u_decoder.u_dec_mem.g_buffer[0].g_bank[t].u_ram.flip_bit(request.word, request.position);
          else dut.u_decoder.u_dec_mem.g_buffer[1].g_bank[t].u_ram.flip_bit(request.word, request.position);
          MEM_ENC_ILV:
          if (t == 0) dut.u_encoder.u_ilv_ram.flip_bit(request.word, request.position);
          default: fail($sformatf("no bit-flip path into memory %0d", request.memory));
        endcase
      end
    end
  end

  // Note the first read of a flipped word after its flip, which is the read that fails, and the ports that made it.
  // The frame buffers, E_o2i and E_i2o have a port per step. A frame-buffer read checks only the lane of its symbol,
  // so it counts only when the store selects the flipped lane for that port.
  always @(posedge clk) begin
    if ((flip_read_cycle == 0 || flip_read_cycle == cycle) && cycle > flip_applied_cycle) begin
      foreach (flip_watch[i]) begin
        automatic stored_bit_t target = array_bit(flip_watch[i]);
        automatic int unsigned lane = flip_watch[i].word % STEPS;
        for (int p = 0; p < STEPS; p++) begin
          automatic bit read = 1'b0;
          if (target.bank == t) begin
            case (target.memory)
              MEM_FRAME:
              if (int'(dut.u_llr_store.rd_lane[p]) == lane) begin
                if (target.buffer == 0)
                  read = word_read(dut.u_llr_store.g_buf[0].g_bank[t].u_ram.req[p],
                                   dut.u_llr_store.g_buf[0].g_bank[t].u_ram.we[p],
                                   dut.u_llr_store.g_buf[0].g_bank[t].u_ram.addr[p], target.word);
                else
                  read = word_read(dut.u_llr_store.g_buf[1].g_bank[t].u_ram.req[p],
                                   dut.u_llr_store.g_buf[1].g_bank[t].u_ram.we[p],
                                   dut.u_llr_store.g_buf[1].g_bank[t].u_ram.addr[p], target.word);
              end
              MEM_EXT_O2I:
              read = word_read(dut.u_decoder.u_e_o2i.g_bank[t].u_ram.req[p], dut.u_decoder.u_e_o2i.g_bank[t].u_ram.we[p],
                               dut.u_decoder.u_e_o2i.g_bank[t].u_ram.addr[p], target.word);
              MEM_EXT_I2O:
              read = word_read(dut.u_decoder.u_e_i2o.g_bank[t].u_ram.req[p], dut.u_decoder.u_e_i2o.g_bank[t].u_ram.we[p],
                               dut.u_decoder.u_e_i2o.g_bank[t].u_ram.addr[p], target.word);
              MEM_DECISION:
              if (p == 0) begin
                if (target.buffer == 0)
                  read = word_read(dut.u_decoder.u_dec_mem.g_buffer[0].g_bank[t].u_ram.req[0],
                                   dut.u_decoder.u_dec_mem.g_buffer[0].g_bank[t].u_ram.we[0],
                                   dut.u_decoder.u_dec_mem.g_buffer[0].g_bank[t].u_ram.addr[0], target.word);
                else
                  read = word_read(dut.u_decoder.u_dec_mem.g_buffer[1].g_bank[t].u_ram.req[0],
                                   dut.u_decoder.u_dec_mem.g_buffer[1].g_bank[t].u_ram.we[0],
                                   dut.u_decoder.u_dec_mem.g_buffer[1].g_bank[t].u_ram.addr[0], target.word);
              end
              MEM_ENC_ILV:
              if (t == 0 && p == 0)
                read = word_read(dut.u_encoder.u_ilv_ram.req[0], dut.u_encoder.u_ilv_ram.we[0],
                                 dut.u_encoder.u_ilv_ram.addr[0], target.word);
              default: read = 1'b0;
            endcase
          end
          if (read) begin
            flip_read_cycle = cycle;
            flip_read_ports[p] = 1'b1;
          end
        end
      end
    end
  end
end
`else
always @(flip_now) fail("the netlist has no RAM hierarchy for the bit-flip hook");
`endif

// Queue a flip without applying it, for several bits flipped in the same cycle
function automatic void queue_flip(mem_id_e memory, int unsigned buffer, int unsigned bank, int unsigned word,
                                   int unsigned position);
  stored_bit_t request;
  request.memory = memory;
  request.buffer = buffer;
  request.bank = bank;
  request.word = word;
  request.position = position;
  flip_requests.push_back(request);
  flip_pending.push_back(request);
endfunction

// Apply every queued flip in this time step and watch its words for the first read
task automatic apply_flips();
  flip_watch = flip_pending;
  flip_pending.delete();
  flip_applied_cycle = cycle;
  flip_read_cycle = 0;
  flip_read_ports = '0;
  ->flip_now;
endtask

function automatic string port_names(logic [1:0] ports);
  case (ports)
    2'b01: return "A";
    2'b10: return "B";
    2'b11: return "A and B";
    default: return "none";
  endcase
endfunction

// Cycle of the first read of a flipped word since the last flips, the event of the recovery bound
function automatic longint unsigned failing_read_cycle(string what, longint unsigned flip_cycle);
  if (flip_read_cycle == 0) begin
    fail($sformatf("%s: no read of a flipped word seen", what));
    return flip_cycle;
  end
  note($sformatf("%s: flipped word first read %0d cycles after the flip, on port %s", what, flip_read_cycle - flip_cycle,
                 port_names(flip_read_ports)));
  return flip_read_cycle;
endfunction

task automatic flip_stored_bit(mem_id_e memory, int unsigned buffer, int unsigned bank, int unsigned word,
                               int unsigned position);
  queue_flip(memory, buffer, bank, word, position);
  apply_flips();
  note($sformatf("flipped memory %0d, buffer %0d, bank %0d, word %0d, bit %0d", memory, buffer, bank, word, position));
endtask

function automatic logic [63:0] parity_address(int unsigned buffer, int unsigned bank, int unsigned word);
  return (64'(buffer) << (PAR_WORD_W + PAR_BANK_W)) | (64'(bank) << PAR_WORD_W) | 64'(word);
endfunction

// Last decoded-data write of each job
always @(posedge clk) begin
  if (rst_n && m_axi_awvalid && m_axi_awready && !in_cq(m_axi_awaddr) && fetch_ptr != 0) begin
    data_write_cycle[fetch_ptr-1] = cycle;
    if (data_write_count.exists(fetch_ptr - 1)) data_write_count[fetch_ptr-1]++;
    else data_write_count[fetch_ptr-1] = 1;
  end
end

// Inner-half step at which position i is first read, the next lane's warm-up reading the end of a segment
function automatic int unsigned inner_read_step(int unsigned i, int unsigned w);
  int unsigned offset = i % w;
  return (offset + INNER_WARMUP >= w) ? offset + INNER_WARMUP - w : offset + INNER_WARMUP;
endfunction

// Choose among the words at the start of each bank, which the outer half writes first, and name the lane read first.
// A read checks only the lane it uses, so a flip in the other lane would fail only at a later read.
function automatic void pick_o2i_word(output int unsigned bank, output int unsigned word, output int unsigned lane,
                                      output int unsigned read_step);
  int unsigned n = slot_n(0);
  int unsigned w = n / S;
  int unsigned position[] = new[n];
  int unsigned best = n;
  longint unsigned f1 = slots[0].f1;
  longint unsigned f2 = slots[0].f2;

  // Invert the interleaver
  for (int unsigned i = 0; i < n; i++) begin
    longint unsigned index = (f1 * i + f2 * i * i) % n;
    position[index] = i;
  end

  // Take the word whose earlier read is closest to the target step
  bank = 0;
  word = 0;
  lane = 0;
  read_step = 0;
  for (int unsigned t = 0; t < S; t++) begin
    for (int unsigned offset = 0; offset < 2 * INNER_WARMUP && offset + 1 < w; offset += 2) begin
      int unsigned first = inner_read_step(position[t*w+offset], w);
      int unsigned second = inner_read_step(position[t*w+offset+1], w);
      int unsigned step = (second < first) ? second : first;
      int unsigned distance = (step > O2I_READ_STEP) ? step - O2I_READ_STEP : O2I_READ_STEP - step;
      if (distance < best) begin
        best = distance;
        bank = t;
        word = offset / 2;
        lane = (second < first) ? 1 : 0;
        read_step = step;
      end
    end
  end
endfunction

// DECODE job with the results of one line of the model's job list
function automatic job_t model_job(int field[6], int unsigned index);
  job_t job = new_job(OP_DECODE, 0, field[0], 2'(field[1]));
  job.status_mask = 8'(1) << field[3];
  job.check_iters = 1'b1;
  job.iters = field[4];
  job.check_corrected = 1'b1;
  job.corrected = field[5];
  job.check_data = 1'b1;
  read_words($sformatf("job%0d.hex", index), job.data);
  job.check_sync = 1'b1;
  job.sync_valid = 1'b1;
  job.sync_offset = 0;
  job.inverted = 1'b0;
  job.flywheel = 1'b0;
  return job;
endfunction

task automatic wait_frames(int unsigned count, string what);
  logic [31:0] frames;
  longint unsigned start = cycle;
  forever begin
    reg_read(REG_STAT_FRAMES, frames);
    if (frames >= count) break;
    if (cycle - start > 200_000) begin
      fail($sformatf("%s: %0d frames captured, expected %0d", what, frames, count));
      break;
    end
    wait_cycles(64);
  end
endtask

// E_o2i bit flipped between its write and its next read, then a frame-buffer bit twice, each followed by a decode.
// The recovery bound counts from the first read of the flipped word, the read that finds the error.
task automatic test_parity();
  slot_t cfg;
  logic [6:0] symbols[$];
  logic [31:0] frames;
  string command;
  int status;
  int fd;
  int field[2][6];
  int unsigned frame_len;
  int unsigned job_frame;
  int unsigned captured = 0;
  longint unsigned start;
  longint unsigned span[2];
  longint unsigned flip_cycle;
  int unsigned serial;
  int unsigned buffer;
  int unsigned bank;
  int unsigned word;
  int unsigned lane;
  int unsigned position;
  int unsigned read_step;
  job_t job;

  // Make the model vectors
  command = $sformatf("python3 dv/tb/rsc_tb_vectors.py %s %0d %0d %s%s", PARITY_CASE, S, seed, out_dir,
                      algorithm_option());
  note($sformatf("running %s", command));
  status = $system(command);
  if (status != 0 || !read_case()) begin
    fail($sformatf("vector generation exited with %0d", status));
    return;
  end
  fd = $fopen(case_path("jobs.txt"), "r");
  if (fd == 0) begin
    fail("cannot open jobs.txt");
    return;
  end
  for (int j = 0; j < 2; j++) begin
    int value[6];
    if ($fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4], value[5]) != 6)
      fail($sformatf("jobs.txt line %0d unreadable", j + 1));
    field[j] = value;
  end
  $fclose(fd);
  if (field[0][0] < 3 || field[0][1] != 0) fail("the parity job needs at least 3 iterations and no stop condition");

  // Tables, slot, rings and receive path from the case
  read_hex_rows("outer.hex", outer_rows);
  read_hex_rows("inner.hex", inner_rows);
  load_tables(outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"));
  cfg.k = case_get("k");
  cfg.period = case_get("period");
  cfg.mask = 16'(case_get("mask"));
  cfg.f1 = case_get("f1");
  cfg.f2 = case_get("f2");
  cfg.crc_len = case_get("crc_len");
  cfg.crc_poly = 32'(case_get("crc_poly"));
  cfg.scale = case_get("scale");
  cfg.algorithm = case_get("rule");
  program_slot(0, cfg);
  setup_rings(4, 4);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  reg_write(REG_RX_CHAN, 32'(case_get("enable_a")) | (32'(case_get("enable_b")) << 1) | (32'(case_get("weight_a"
            )) << 8) | (32'(case_get("weight_b")) << 12));
  reg_write(REG_RX_SLOT, 0);
  reg_write(REG_MARKER_LO, 32'(case_get("marker_lo")));
  reg_write(REG_MARKER_HI, 32'(case_get("marker_hi")));
  reg_write(REG_SYNC_THRESH, 32'(case_get("acquire")) | (32'(case_get("track")) << 16));
  reg_write(REG_FLYWHEEL, 32'(case_get("misses")));
  fast_memory();
  frame_len = MARKER_LEN + slot_n(0);

  // Queue a generated frame, the model frames, then generated frames for the frame-buffer case
  push_random_frame(slot_n(0));
  read_symbols("pre_a.hex", symbols);
  foreach (symbols[i]) src_a.queue.push_back(symbols[i]);
  job_frame = 1 + symbols.size() / frame_len;
  read_symbols("pre_b.hex", symbols);
  foreach (symbols[i]) src_b.queue.push_back(symbols[i]);
  read_symbols("chan_a.hex", symbols);
  foreach (symbols[i]) src_a.queue.push_back(symbols[i]);
  read_symbols("chan_b.hex", symbols);
  foreach (symbols[i]) src_b.queue.push_back(symbols[i]);
  for (int f = 0; f < 4; f++) push_random_frame(slot_n(0));
  enable(1'b1, 1'b1);

  // Decode every frame ahead of the first model job frame, the first two as timing runs of one and two iterations
  start = cycle;
  forever begin
    bit past = src_a.sent >= job_frame * frame_len + MARKER_LEN + 250;
    reg_read(REG_STAT_FRAMES, frames);
    while (captured < frames) begin
      job = decode_job(captured == 1 ? 2 : 1);
      post(job);
      captured++;
    end
    if (past) break;
    if (cycle - start > 200_000) begin
      fail($sformatf("%0d frames captured before the model job frames", captured));
      return;
    end
    wait_cycles(64);
  end
  note($sformatf("%0d frames captured ahead of the model job frames", captured));
  if (captured < 2) begin
    fail("fewer than two frames for the timing runs");
    return;
  end
  reap(captured);
  for (int i = 0; i < 2; i++) begin
    if (!data_write_cycle.exists(i)) begin
      fail($sformatf("timing run %0d wrote no data", i));
      return;
    end
    span[i] = data_write_cycle[i] - jobs[i].fetch_cycle;
    note($sformatf("%0d iterations: %0d data writes, the last after %0d cycles", i + 1, data_write_count[i], span[i]));
  end

  // Model job frame 0 with an E_o2i bit flipped at the end of iteration 2, then job frame 1
  pick_o2i_word(bank, word, lane, read_step);
  position = lane * LLR_W + $urandom_range(LLR_W - 1);
  note($sformatf("E_o2i bank %0d word %0d lane %0d, first read about %0d steps into the inner half", bank, word, lane,
                 read_step));
  wait_frames(captured + 1, "model job frame 0");
  serial = jobs.size();
  job = new_job(OP_DECODE, 0, field[0][0], 2'(field[0][1]));
  expect_status(job, ST_PARITY);
  post(job);
  job = model_job(field[1], 1);
  post(job);
  wait_fetch(serial);
  flip_cycle = jobs[serial].fetch_cycle + span[1] - FLIP_LEAD;
  if (cycle > flip_cycle) fail("flip time already past");
  while (cycle < flip_cycle) @(posedge clk);
  flip_stored_bit(MEM_EXT_O2I, 0, bank, word, position);
  wait_done(serial);
  wait_fetch(serial + 1);
  check_recovery("E_o2i parity", failing_read_cycle("E_o2i parity", flip_cycle), serial);
  reap(2);
  expect_error(ERR_SRC_PARITY, 8'(MEM_EXT_O2I), jobs[serial].index, parity_address(0, bank, word));
  reg_expect(REG_ERR_COUNT, 0, 32'h7, "error log after the E_o2i entry");
  reg_expect(REG_IRQ_STATUS, 32'h13, 32'h13, "IRQ_STATUS after the E_o2i parity error");
  reg_write(REG_IRQ_STATUS, 32'h1f);

  // Frame buffers: flip a bit of a frame before its job starts, then decode the next frame clean, twice
  for (int round = 0; round < 2; round++) begin
    string what = $sformatf("frame-buffer parity %0d", round + 1);
    wait_frames(captured + 3 + 2 * round, "frame after the model job frames");
    buffer = (captured + 2 + 2 * round) % 2;
    bank = $urandom_range(S - 1);
    word = $urandom_range(slot_n(0) / S - 1);
    position = $urandom_range(LLR_W - 1);
    flip_cycle = cycle;
    flip_stored_bit(MEM_FRAME, buffer, bank, word, position);
    serial = jobs.size();
    job = new_job(OP_DECODE, 0, 3, 2'b00);
    expect_status(job, ST_PARITY);
    post(job);
    job = decode_job(2);
    post(job);
    wait_done(serial);
    wait_fetch(serial + 1);
    check_recovery(what, failing_read_cycle(what, flip_cycle), serial);
    reap(2);
    expect_error(ERR_SRC_PARITY, 8'(MEM_FRAME), jobs[serial].index, parity_address(buffer, bank, word));
    reg_expect(REG_IRQ_STATUS, 32'h13, 32'h13, "IRQ_STATUS after the frame-buffer parity error");
    reg_write(REG_IRQ_STATUS, 32'h1f);
  end

  reg_expect(REG_ERR_COUNT, 0, 32'h7, "error log after the frame-buffer entries");
  reg_expect(REG_STAT_BASE + 12'h0C, 3, '1, "STAT_PARITY");
endtask

// Model cases
`include "rsc_tb_model_case.svh"
`include "rsc_tb_cover_tests.svh"
`include "rsc_tb_closure_tests.svh"
`include "rsc_tb_random.svh"
`include "rsc_tb_random_err.svh"
`include "rsc_tb_parity_tests.svh"
`include "rsc_tb_slot_tests.svh"
`include "rsc_tb_concurrent_tests.svh"
`include "rsc_tb_spec_tests.svh"
`include "rsc_tb_iface_tests.svh"
`include "rsc_tb_map_tests.svh"
`include "rsc_tb_steps_tests.svh"
`include "rsc_tb_sync_tests.svh"

// Call each test from its own class method. Verilator inlines a module task into its caller but keeps a class
// method as a C++ function of its own, so the tests do not all land in the function of the main initial block.
class test_runner;
  task run_reg_reset();
    test_reg_reset();
  endtask

  task run_desc_err();
    test_desc_err();
  endtask

  task run_cq_full();
    test_cq_full();
  endtask

  task run_bus_err_desc();
    test_bus_err_desc();
  endtask

  task run_bus_err_data();
    test_bus_err_data();
  endtask

  task run_bus_err_cpl();
    test_bus_err_cpl();
  endtask

  task run_abort();
    test_abort();
  endtask

  task run_abort_late();
    test_abort_late();
  endtask

  task run_erasure_frame();
    test_erasure_frame();
  endtask

  task run_desc_err_gen();
    test_desc_err_gen();
  endtask

  task run_table_commit();
    test_table_commit();
  endtask

  task run_reset_first_cycle();
    test_reset_first_cycle();
  endtask

  task run_reset_mid();
    test_reset_mid();
  endtask

  task run_throughput();
    test_throughput();
  endtask

  task run_parity();
    test_parity();
  endtask

  task run_parity_memories();
    test_parity_memories();
  endtask

  task run_parity_first_address();
    test_parity_first_address();
  endtask

  task run_model_case();
    test_model_case();
  endtask

  task run_cover();
    test_cover();
  endtask

  task run_loopback();
    test_loopback();
  endtask

  task run_abort_iters();
    test_abort_iters();
  endtask

  task run_axi_outstanding();
    test_axi_outstanding();
  endtask

  task run_throughput_gen();
    test_throughput_gen();
  endtask

  task run_random();
    test_random();
  endtask

  task run_random_err();
    test_random_err();
  endtask

  task run_slot_case();
    test_slot_case();
  endtask

  task run_commit_during_derive();
    test_commit_during_derive();
  endtask

  task run_abort_during_start();
    test_abort_during_start();
  endtask

  task run_abort_twice();
    test_abort_twice();
  endtask

  task run_abort_cpl_edge();
    test_abort_cpl_edge();
  endtask

  task run_sq_tail_fetch();
    test_sq_tail_fetch();
  endtask

  task run_enable_fetch();
    test_enable_fetch();
  endtask

  task run_rx_slot_commit();
    test_rx_slot_commit();
  endtask

  task run_encode_marker_write();
    test_encode_marker_write();
  endtask

  task run_rx_disable_hold();
    test_rx_disable_hold();
  endtask

  task run_rx_slot_unusable();
    test_rx_slot_unusable();
  endtask

  task run_irq_mask();
    test_irq_mask();
  endtask

  task run_sync_flywheel();
    test_sync_flywheel();
  endtask

  task run_status_priority();
    test_status_priority();
  endtask

  task run_table_commit_decode();
    test_table_commit_decode();
  endtask

  task run_map_alg_switch();
    test_map_alg_switch();
  endtask

  task run_desc_reserved();
    test_desc_reserved();
  endtask

  task run_ring_resize();
    test_ring_resize();
  endtask

  task run_ring_setup_busy();
    test_ring_setup_busy();
  endtask

  task run_stat_counters();
    test_stat_counters();
  endtask

  task run_steps_recovery();
    test_steps_recovery();
  endtask

  task run_steps_throughput();
    test_steps_throughput();
  endtask

  task run_early_flywheel();
    test_early_flywheel();
  endtask

  task run_early_invert();
    test_early_invert();
  endtask

  task run_slot_change_long();
    test_slot_change_long();
  endtask

  task run_slot_change_short();
    test_slot_change_short();
  endtask

  task run_late_loss();
    test_late_loss();
  endtask

  task run_slip_loss();
    test_slip_loss();
  endtask
endclass

task automatic run_test(string name);
  test_runner runner = new;
  apply_reset(10);
  case (name)
    "reg_reset": runner.run_reg_reset();
    "desc_err": runner.run_desc_err();
    "cq_full": runner.run_cq_full();
    "bus_err_desc": runner.run_bus_err_desc();
    "bus_err_data": runner.run_bus_err_data();
    "bus_err_cpl": runner.run_bus_err_cpl();
    "abort": runner.run_abort();
    "abort_late": runner.run_abort_late();
    "erasure_frame": runner.run_erasure_frame();
    "desc_err_gen": runner.run_desc_err_gen();
    "table_commit": runner.run_table_commit();
    "reset_first_cycle": runner.run_reset_first_cycle();
    "reset_mid": runner.run_reset_mid();
    "throughput": runner.run_throughput();
    "parity": runner.run_parity();
    "parity_memories": runner.run_parity_memories();
    "parity_first_address": runner.run_parity_first_address();
    "model_case": runner.run_model_case();
    "cover": runner.run_cover();
    "loopback": runner.run_loopback();
    "abort_iters": runner.run_abort_iters();
    "axi_outstanding": runner.run_axi_outstanding();
    "throughput_gen": runner.run_throughput_gen();
    "random": runner.run_random();
    "random_err": runner.run_random_err();
    "slot_case": runner.run_slot_case();
    "commit_during_derive": runner.run_commit_during_derive();
    "abort_during_start": runner.run_abort_during_start();
    "abort_twice": runner.run_abort_twice();
    "abort_cpl_edge": runner.run_abort_cpl_edge();
    "sq_tail_fetch": runner.run_sq_tail_fetch();
    "enable_fetch": runner.run_enable_fetch();
    "rx_slot_commit": runner.run_rx_slot_commit();
    "encode_marker_write": runner.run_encode_marker_write();
    "rx_disable_hold": runner.run_rx_disable_hold();
    "rx_slot_unusable": runner.run_rx_slot_unusable();
    "irq_mask": runner.run_irq_mask();
    "sync_flywheel": runner.run_sync_flywheel();
    "status_priority": runner.run_status_priority();
    "table_commit_decode": runner.run_table_commit_decode();
    "map_alg_switch": runner.run_map_alg_switch();
    "desc_reserved": runner.run_desc_reserved();
    "ring_resize": runner.run_ring_resize();
    "ring_setup_busy": runner.run_ring_setup_busy();
    "stat_counters": runner.run_stat_counters();
    "steps_recovery": runner.run_steps_recovery();
    "steps_throughput": runner.run_steps_throughput();
    "early_flywheel": runner.run_early_flywheel();
    "early_invert": runner.run_early_invert();
    "slot_change_long": runner.run_slot_change_long();
    "slot_change_short": runner.run_slot_change_short();
    "late_loss": runner.run_late_loss();
    "slip_loss": runner.run_slip_loss();
    default: fail($sformatf("unknown test %s", name));
  endcase
  check_map_jobs();
endtask
