// Concurrent request tests

// Edges of the last APB access to ABORT, SQ_TAIL and CTRL, by the cycle value sampled at the access edge
longint unsigned abort_write_edge;
longint unsigned sq_tail_edge;
longint unsigned ctrl_write_edge;

always @(posedge clk) begin
  if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite) begin
    if (apb_paddr == REG_ABORT) abort_write_edge <= cycle;
    if (apb_paddr == REG_SQ_TAIL) sq_tail_edge <= cycle;
    if (apb_paddr == REG_CTRL) ctrl_write_edge <= cycle;
  end
end

// Last beat of every descriptor read, in fetch order
longint unsigned desc_last_edges[$];

always @(posedge clk) begin
  if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 4'd0) desc_last_edges.push_back(cycle);
end

// Two ABORT writes for one job, and an abort of a job that is not yet fetched right after one that stops
task automatic test_abort_twice();
  slot_t cfg = make_slot(1024, 1, 16'h3, 1);
  logic [63:0] words[$];
  bit frame[$];
  job_t job;
  int unsigned serial;
  int unsigned frames_before;
  int unsigned stats[STAT_COUNT];

  bring_up(cfg);
  fast_memory();
  start_rx(5);

  note("two aborts of one decode");
  serial = jobs.size();
  job = decode_job(16);
  expect_status(job, ST_ABORTED);
  post(job);
  job = decode_job(2);
  post(job);
  wait_fetch(serial);
  wait_cycles(2000);
  abort_job(jobs[serial].index);
  abort_job(jobs[serial].index);
  reap(2);

  note("abort of the decode in flight, then of the next one before its fetch");
  serial = jobs.size();
  job = decode_job(16);
  expect_status(job, ST_ABORTED);
  post(job);
  job = decode_job(2);
  post(job);
  wait_fetch(serial);
  wait_cycles(2000);
  abort_job(jobs[serial].index);
  abort_job(jobs[serial+1].index);
  if (fetch_ptr > serial + 1) fail("next job fetched before the second abort was written, the case is not reached");
  reap(2);

  note("two aborts of one encode");
  serial = jobs.size();
  frames_before = sink.frames();
  job = encode_job(words);
  expect_status(job, ST_ABORTED);
  post(job);
  job = encode_job(words);
  post(job);
  wait_fetch(serial);
  while (sink.bits.size() < sink.frame_start(frames_before) + 100) @(posedge clk);
  abort_job(jobs[serial].index);
  abort_job(jobs[serial].index);
  reap(2);
  if (sink.frames() != frames_before + 2)
    fail($sformatf("%0d modulator frames for an aborted and a whole encode, expected 2", sink.frames() - frames_before));
  else if (!sink.frame_error[frames_before]) fail("the aborted encode frame ended without tuser");
  encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
  check_frame(frames_before + 1, frame, 1'b0, "encode after two aborts");

  read_stats(stats);
  if (stats[5] != 3) fail($sformatf("STAT_ABORTED %0d after three aborted jobs", stats[5]));
endtask

// ABORT writes swept across the start of an encode's completion write
localparam int unsigned ABORT_FREE_CYCLES = 4;

task automatic test_abort_cpl_edge();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);
  logic [63:0] words[$];
  bit frame[$];
  job_t job;
  int unsigned serial;
  int unsigned frames_before;
  longint unsigned lead;
  longint start_offset;
  int last_aborted;
  int first_kept;

  bring_up(cfg);
  fast_memory();

  note("reference encode, completion write start measured from the descriptor fetch");
  serial = jobs.size();
  frames_before = sink.frames();
  job = encode_job(words);
  post(job);
  reap(1);
  lead = cpl_aw_cycles[serial] - jobs[serial].fetch_cycle;
  note($sformatf("completion write starts %0d cycles after the descriptor fetch", lead));

  last_aborted = -1000;
  first_kept = 1000;
  for (int k = -10; k <= 2; k++) begin
    bit aborted;
    serial = jobs.size();
    frames_before = sink.frames();
    job = encode_job(words);
    allow_status(job, ST_ABORTED);
    post(job);
    encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
    wait_fetch(serial);
    wait_until(longint'(jobs[serial].fetch_cycle + lead) + longint'(k) - 2);
    abort_job(jobs[serial].index);
    reap(1);
    start_offset = longint'(abort_write_edge) - longint'(cpl_aw_cycles[serial]);
    aborted = jobs[serial].status == 8'(ST_ABORTED);
    note($sformatf("ABORT applied %0d cycles from the completion write start: %s", start_offset,
                   status_name(jobs[serial].status)));
    if (aborted && start_offset >= 0)
      fail($sformatf("ABORT applied in the completion write's first cycle or later (%0d) stopped the job", start_offset));
    if (!aborted && start_offset < -longint'(ABORT_FREE_CYCLES))
      fail($sformatf("ABORT applied %0d cycles before the completion write had no effect", -start_offset));
    if (aborted) last_aborted = (start_offset > last_aborted) ? int'(start_offset) : last_aborted;
    else first_kept = (start_offset < first_kept) ? int'(start_offset) : first_kept;
    if (sink.frames() != frames_before + 1) begin
      fail($sformatf("%0d modulator frames for one encode", sink.frames() - frames_before));
    end else if (!aborted || !sink.frame_error[frames_before]) begin
      check_frame(frames_before, frame, 1'b0, $sformatf("encode with an ABORT at %0d", start_offset));
    end
  end
  if (last_aborted >= first_kept)
    fail($sformatf("an ABORT at %0d stopped the job although one at %0d did not", last_aborted, first_kept));
  if (last_aborted < -1000 + 1 || first_kept > 999) fail("the sweep did not reach both outcomes");
endtask

// SQ_TAIL writes applied in every cycle of a descriptor fetch
task automatic test_sq_tail_fetch();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);
  job_t job;
  int unsigned serial;
  longint unsigned lead;
  longint unsigned fetch_edge;
  longint unsigned span;
  bit hits[32];

  bring_up(cfg);
  fast_memory();
  mem.read_latency = 12;

  note("reference pair, second fetch measured from the first completion write");
  serial = jobs.size();
  job = bad_job(8'h00);
  post(job, 1'b0);
  job = bad_job(8'h00);
  post(job);
  reap(2);
  lead = jobs[serial+1].fetch_cycle - cpl_aw_cycles[serial];

  hits = '{default: 1'b0};
  span = 0;
  for (int k = -1; k <= 18; k++) begin
    longint offset;
    serial = jobs.size();
    job = bad_job(8'h00);
    post(job, 1'b0);
    job = bad_job(8'h00);
    post(job);
    job = bad_job(8'h00);
    post(job, 1'b0);
    while (cpl_aw_cycles.size() <= serial) @(posedge clk);
    wait_until(longint'(cpl_aw_cycles[serial] + lead) + longint'(k) - 2);
    ring_tail();
    reap(3);
    fetch_edge = jobs[serial+1].fetch_cycle;
    foreach (fetch_cycles[i]) if (fetch_cycles[i] == fetch_edge) span = desc_last_edges[i] - fetch_edge;
    offset = longint'(sq_tail_edge) - longint'(fetch_edge);
    note($sformatf("SQ_TAIL applied %0d cycles after the descriptor address, last beat at %0d", offset, span));
    if (offset >= 0 && offset < 32) hits[offset] = 1'b1;
    if (jobs[serial+2].fetch_cycle <= jobs[serial+1].done_cycle)
      fail("the third descriptor was fetched before the second completion received OKAY");
  end
  for (int i = 0; i <= int'(span); i++) if (!hits[i]) fail($sformatf("no SQ_TAIL write %0d cycles into the fetch", i));
endtask

// CTRL.ENABLE cleared as the next descriptor fetch is due
task automatic test_enable_fetch();
  slot_t cfg = make_slot(128, 1, 16'h3, 1);
  job_t job;
  int unsigned serial;
  longint unsigned lead;
  longint offset;
  bit fetched_seen;
  bit held_seen;

  bring_up(cfg);
  fast_memory();

  note("reference pair, next fetch measured from the completion write");
  serial = jobs.size();
  job = bad_job(8'h00);
  post(job, 1'b0);
  job = bad_job(8'h00);
  post(job, 1'b0);
  ring_tail();
  reap(2);
  lead = jobs[serial+1].fetch_cycle - cpl_aw_cycles[serial];
  note($sformatf("next descriptor fetched %0d cycles after the completion write starts", lead));

  fetched_seen = 1'b0;
  held_seen = 1'b0;
  for (int k = -3; k <= 3; k++) begin
    serial = jobs.size();
    job = bad_job(8'h00);
    post(job, 1'b0);
    job = bad_job(8'h00);
    post(job, 1'b0);
    ring_tail();
    while (cpl_aw_cycles.size() <= serial) @(posedge clk);
    wait_until(longint'(cpl_aw_cycles[serial] + lead) + longint'(k) - 2);
    enable(1'b0, 1'b0);
    wait_cycles(400);
    if (fetch_ptr > serial + 1) begin
      offset = longint'(jobs[serial+1].fetch_cycle) - longint'(ctrl_write_edge);
      note($sformatf("CTRL.ENABLE cleared %0d cycles before the next descriptor address", offset));
      fetched_seen = 1'b1;
      if (offset > 2) fail($sformatf("descriptor address %0d cycles after CTRL.ENABLE was cleared", offset));
    end else begin
      note($sformatf("CTRL.ENABLE cleared %0d cycles after the reference fetch, no fetch",
                     longint'(ctrl_write_edge) - longint'(cpl_aw_cycles[serial] + lead)));
      held_seen = 1'b1;
    end
    enable(1'b1, 1'b0);
    reap(2);
  end
  if (!fetched_seen || !held_seen) fail("the sweep did not reach both a held and an issued fetch");
endtask

// Commit of the receive slot while a frame is captured, its starting marker already decided
localparam int unsigned CAPTURED_SYMBOLS = 300;

task automatic test_rx_slot_commit();
  slot_t cfg = make_slot(256, 1, 16'h3, 1);
  job_t job;
  int unsigned serial;
  logic [31:0] frames;

  bring_up(cfg);
  fast_memory();
  enable(1'b0, 1'b0);
  setup_rx_generated(0);
  enable(1'b1, 1'b1);

  note("three frames, then the marker and part of the fourth");
  for (int i = 0; i < 2; i++) post(decode_job(2));
  for (int i = 0; i < 3; i++) push_random_frame(slot_n(0));
  push_random_frame(CAPTURED_SYMBOLS);
  src_a.wait_empty();
  src_b.wait_empty();
  reap(2);
  wait_cycles(400);
  reg_read(REG_STAT_FRAMES, frames);
  if (frames != 3) fail($sformatf("%0d frames captured before the commit, expected 3", frames));

  // Commit a new K, so that the captured frames and the one in capture keep the old generation and N
  note("commit of the receive slot to a new K with the stream stopped in the fourth frame");
  program_slot(0, make_slot(264, 1, 16'h3, 1));
  serial = jobs.size();
  for (int i = 0; i < 4; i++) begin
    job = decode_job(2);
    if (i < 2) expect_status(job, ST_DESC_ERR);
    post(job);
  end
  for (int unsigned i = CAPTURED_SYMBOLS; i < kept_bits(cfg.k, cfg.period, cfg.mask); i++) begin
    logic signed [5:0] symbol = 6'($signed($urandom_range(14)) - 7);
    src_a.push(symbol, 1'b0);
    src_b.push(symbol, 1'b0);
  end
  for (int i = 0; i < 3; i++) push_random_frame(slot_n(0));
  reap(4);
  for (int i = 0; i < 2; i++)
    expect_error(ERR_SRC_DESC, DESC_CODE_FRAME, jobs[serial+i].index, SQ_BASE + 64'(32 * jobs[serial+i].index));
endtask

// MARKER_LO and MARKER_HI rewritten while an ENCODE job streams, then a second ENCODE job
localparam logic [63:0] ENCODE_MARKER_EARLY = 64'hA5C3_0F96_1E2D_3C4B;
localparam logic [63:0] ENCODE_MARKER_LATE = 64'h6B1D_E247_88F0_0C35;
localparam int unsigned ENCODE_MARKER_READ_LATENCY = 120;

longint unsigned marker_write_edge;
longint unsigned mod_first_valid;
bit mod_valid_seen;

always @(posedge clk) begin
  if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite &&
      (apb_paddr == REG_MARKER_LO || apb_paddr == REG_MARKER_HI))
    marker_write_edge <= cycle;
  if (rst_n && m_mod_tvalid && !mod_valid_seen) begin
    mod_valid_seen  <= 1'b1;
    mod_first_valid <= cycle;
  end
end

task automatic test_encode_marker_write();
  slot_t cfg = make_slot(512, 1, 16'h3, 1);
  logic [63:0] first_words[$];
  logic [63:0] second_words[$];
  logic [63:0] final_marker = {ENCODE_MARKER_LATE[63:32], ENCODE_MARKER_EARLY[31:0]};
  bit frame[$];
  job_t job;
  int unsigned serial;
  int unsigned frames_before;
  int unsigned base;
  int unsigned length = MARKER_LEN + kept_bits(512, 1, 16'h3);

  bring_up(cfg);
  fast_memory();
  mem.read_latency = ENCODE_MARKER_READ_LATENCY;
  sink.ready_pct = 50;

  note("two ENCODE jobs posted together, marker rewritten while the first one runs");
  serial = jobs.size();
  frames_before = sink.frames();
  base = sink.bits.size();
  // Clear it with a nonblocking write like the monitor's, as Verilator rejects a mix of both kinds from a class method
  mod_valid_seen <= 1'b0;
  job = encode_job(first_words);
  post(job, 1'b0);
  job = encode_job(second_words);
  post(job);

  // Write the whole marker once the first data read shows that the job has started
  wait_fetch(serial);
  while (!(m_axi_arvalid && m_axi_arid == 4'd1)) @(posedge clk);
  note($sformatf("first data read %0d cycles after the descriptor fetch", cycle - jobs[serial].fetch_cycle));
  wait_cycles(4);
  reg_write(REG_MARKER_LO, ENCODE_MARKER_EARLY[31:0]);
  reg_write(REG_MARKER_HI, ENCODE_MARKER_EARLY[63:32]);
  if (mod_valid_seen && mod_first_valid <= marker_write_edge)
    fail("the first beat came before the marker write, the case is not reached");
  else note($sformatf("marker 0x%016h written before the first beat", ENCODE_MARKER_EARLY));

  // Rewrite one half while the marker is sent and the other in mid-frame
  while (sink.bits.size() < base + MARKER_LEN / 2) @(posedge clk);
  reg_write(REG_MARKER_HI, ENCODE_MARKER_LATE[63:32]);
  note($sformatf("MARKER_HI written after %0d bits of the frame", sink.bits.size() - base));
  while (sink.bits.size() < base + length / 2) @(posedge clk);
  reg_write(REG_MARKER_LO, ENCODE_MARKER_EARLY[31:0] ^ 32'hFFFF_0000);
  reg_write(REG_MARKER_LO, final_marker[31:0]);
  note($sformatf("MARKER_LO written twice after %0d bits of the frame", sink.bits.size() - base));
  if (sink.frames() != frames_before)
    fail("the first frame ended before the last marker write, the case is not reached");
  reg_expect(REG_MARKER_LO, final_marker[31:0], '1, "MARKER_LO after the writes");
  reg_expect(REG_MARKER_HI, final_marker[63:32], '1, "MARKER_HI after the writes");

  reap(2);
  if (marker_write_edge >= jobs[serial+1].fetch_cycle)
    fail("the second job was fetched before the last marker write, the case is not reached");
  if (sink.frames() != frames_before + 2)
    fail($sformatf("%0d modulator frames for two ENCODE jobs", sink.frames() - frames_before));

  // Check the first frame with the marker of its start and the second with the last one written
  encode_frame(slots[0], first_words, outer_rows, 2, inner_rows, 1, TB_MARKER, frame);
  check_frame(frames_before, frame, 1'b0, "ENCODE job with the marker rewritten while it runs");
  encode_frame(slots[0], second_words, outer_rows, 2, inner_rows, 1, final_marker, frame);
  check_frame(frames_before + 1, frame, 1'b0, "ENCODE job after the marker writes");
endtask

// Table commit while a decode iterates, frames of two codes from dv/tb/rsc_tb_table_vectors.py
localparam longint unsigned TABLE_POLL_LIMIT = 1_000_000;
localparam int unsigned TABLE_COMMIT_HALF = 2;
localparam int unsigned TABLE_DESC_LATENCY = 200;

typedef struct {
  int unsigned frame;
  int unsigned code;
  int unsigned max_iter;
  int unsigned stop;
  int unsigned status;
  int unsigned iters;
  int unsigned corrected;
} table_result_t;

table_result_t table_results[$];

// Descriptor requests and TABLE_STATUS reads, by the edge that samples the request or the setup cycle
longint unsigned desc_request_edges[$];
bit desc_request_held;
longint unsigned table_setup_edge;
longint unsigned table_read_edges[$];
logic [31:0] table_read_values[$];

always @(posedge clk) begin
  if (!rst_n) begin
    desc_request_held <= 1'b0;
  end else begin
    if (m_axi_arvalid && !desc_request_held && in_sq(m_axi_araddr)) desc_request_edges.push_back(cycle);
    desc_request_held <= m_axi_arvalid && !m_axi_arready && in_sq(m_axi_araddr);
    if (apb_psel && !apb_penable && !apb_pwrite && apb_paddr == REG_TABLE_STATUS) table_setup_edge <= cycle;
    if (apb_psel && apb_penable && apb_pready && !apb_pwrite && apb_paddr == REG_TABLE_STATUS) begin
      table_read_edges.push_back(table_setup_edge);
      table_read_values.push_back(apb_prdata);
    end
  end
end

function automatic string code_name(int unsigned code);
  return code != 0 ? "b" : "a";
endfunction

task automatic read_table_results();
  int fd;
  int field[7];
  table_result_t entry;
  table_results.delete();
  fd = $fopen(case_path("jobs.txt"), "r");
  if (fd == 0) begin
    fail("cannot open jobs.txt");
    return;
  end
  while ($fscanf(fd, "%d %d %d %d %d %d %d", field[0], field[1], field[2], field[3], field[4], field[5], field[6]) == 7)
  begin
    entry.frame = field[0];
    entry.code = field[1];
    entry.max_iter = field[2];
    entry.stop = field[3];
    entry.status = field[4];
    entry.iters = field[5];
    entry.corrected = field[6];
    table_results.push_back(entry);
  end
  $fclose(fd);
  if (table_results.size() != case_get("lines"))
    fail($sformatf("jobs.txt has %0d lines, expected %0d", table_results.size(), case_get("lines")));
endtask

function automatic int table_line(int unsigned frame, int unsigned code);
  foreach (table_results[i]) if (table_results[i].frame == frame && table_results[i].code == code) return i;
  fail($sformatf("jobs.txt has no result of frame %0d with code %s", frame, code_name(code)));
  return -1;
endfunction

// Expect the model's results of a job frame decoded with one code
function automatic void expect_code(ref job_t job, input int unsigned frame, input int unsigned code);
  logic [63:0] words[$];
  int line = table_line(frame, code);
  if (line < 0) return;
  job.status_mask = 8'(1) << table_results[line].status;
  job.check_iters = 1'b1;
  job.iters = table_results[line].iters;
  job.check_corrected = 1'b1;
  job.corrected = table_results[line].corrected;
  job.check_data = 1'b1;
  read_words($sformatf("job%0d_%s.hex", frame, code_name(code)), words);
  job.data = words;
`ifndef RSC_GATE_LEVEL
  dut.u_decoder.u_ext_mon.expect_trace(job.out_addr, case_path($sformatf("trace%0d_%s", frame, code_name(code))));
`endif
endfunction

// DECODE job of a frame, its descriptor fields from the frame's first result line
function automatic job_t table_decode_job(int unsigned frame);
  job_t job = new_job(OP_DECODE, 0, 1, 2'b00);
  foreach (table_results[i]) begin
    if (table_results[i].frame == frame) begin
      job.max_iter = table_results[i].max_iter;
      job.stop = 2'(table_results[i].stop);
      break;
    end
  end
  job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
  job.check_sync = 1'b1;
  job.sync_valid = 1'b1;
  job.sync_offset = 0;
  job.inverted = 1'b0;
  job.flywheel = 1'b0;
  return job;
endfunction

// A job is in flight from its descriptor request to the response of its completion write
function automatic bit job_in_flight(longint unsigned sample);
  foreach (desc_request_edges[j])
  if (j < jobs.size() && sample >= desc_request_edges[j] && (jobs[j].done_cycle == 0 || sample <= jobs[j].done_cycle))
    return 1'b1;
  return 1'b0;
endfunction

// Find the two reads around the clearing of a pending bit and check that a cycle between them has no job in flight
function automatic bit pending_cleared(int unsigned bit_index, string what, output longint unsigned last_set,
                                       output longint unsigned first_clear);
  int last = -1;
  bit idle = 1'b0;
  foreach (table_read_values[i]) if (table_read_values[i][bit_index]) last = i;
  if (last < 0 || last + 1 >= int'(table_read_values.size())) begin
    fail($sformatf("%s: no TABLE_STATUS read saw the bit set and then clear", what));
    return 1'b0;
  end
  last_set = table_read_edges[last];
  first_clear = table_read_edges[last+1];
  for (int i = 0; i < last; i++)
    if (!table_read_values[i][bit_index])
      fail($sformatf("%s: clear at the read of cycle %0d, set again later", what, table_read_edges[i]));
  for (longint unsigned t = last_set; t <= first_clear; t++) if (!job_in_flight(t)) idle = 1'b1;
  if (!idle) fail($sformatf("%s: cleared between cycles %0d and %0d, with a job in flight in each", what, last_set,
                            first_clear));
  note($sformatf("%s: set at the read of cycle %0d, clear at the read of cycle %0d", what, last_set, first_clear));
  return 1'b1;
endfunction

// Read TABLE_STATUS until both commits have taken effect and the queued job's code is known. The active tables
// never change while a job is in flight, so a read between the job's descriptor request and the last beat of its
// descriptor gives the tables the job runs on. The caller stretches the read latency to make room for that read.
task automatic follow_commit(int unsigned queued, int unsigned frame, int unsigned old_code, output int table_code);
  logic [31:0] value;
  longint unsigned last_set[2];
  longint unsigned first_clear[2];
  longint unsigned start = cycle;
  longint unsigned request;
  job_t job;

  table_code = -1;
  do begin
    reg_read(REG_TABLE_STATUS, value);
    if (table_code < 0 && desc_request_edges.size() > queued &&
        table_read_edges[table_read_edges.size()-1] > desc_request_edges[queued]) begin
      request = desc_request_edges[queued];
      if (desc_last_edges.size() != 0 && desc_last_edges[desc_last_edges.size()-1] > request) begin
        fail($sformatf("job frame %0d: its descriptor was read before TABLE_STATUS, raise the read latency", frame));
        break;
      end
      case (value[5:4])
        2'b11: table_code = old_code;
        2'b00: table_code = 1 - int'(old_code);
        default: begin
          fail($sformatf("job frame %0d: TABLE_STATUS 0x%08h with one commit pending, no model result", frame, value));
          break;
        end
      endcase
      job = jobs[queued];
      expect_code(job, frame, table_code);
      jobs[queued] = job;
      note($sformatf("job frame %0d requested in cycle %0d, TABLE_STATUS 0x%08h in its descriptor read, code %s", frame,
                     request, value, code_name(table_code)));
    end
    if (cycle - start > TABLE_POLL_LIMIT) begin
      fail($sformatf("TABLE_STATUS 0x%08h still pending %0d cycles after the commit", value, TABLE_POLL_LIMIT));
      break;
    end
  end while (value[5:4] != 2'b00 || table_code < 0);

  foreach (table_read_values[i])
    if (table_read_values[i][1:0] != 2'b11)
      fail($sformatf("TABLE_STATUS 0x%08h at the read of cycle %0d, both tables should stay valid",
                     table_read_values[i], table_read_edges[i]));
  void'(pending_cleared(TABLE_ST_OUTER_PENDING, "OUTER_PENDING", last_set[0], first_clear[0]));
  void'(pending_cleared(TABLE_ST_INNER_PENDING, "INNER_PENDING", last_set[1], first_clear[1]));
endtask

// Write the tables of one code, then commit both
task automatic commit_code(int unsigned code, logic [10:0] outer[$], logic [10:0] inner[$]);
  foreach (outer[e]) reg_write(REG_TRELLIS_OUTER + 12'(4 * e), 32'(outer[e]));
  foreach (inner[e]) reg_write(REG_TRELLIS_INNER + 12'(4 * e), 32'(inner[e]));
  reg_write(REG_TABLE_CFG, 32'(case_get({"nu_outer_", code_name(code)})) |
                           (32'(case_get({"nu_inner_", code_name(code)})) << 4));
  table_read_edges.delete();
  table_read_values.delete();
  reg_write(REG_TABLE_COMMIT, 32'h3);
endtask

task automatic test_table_commit_decode();
  logic [10:0] outer_b[$];
  logic [10:0] inner_b[$];
  int unsigned first;
  int unsigned latency;
  int table_code;
  job_t job;

  // Vectors, code A tables and the receive path
  run_script($sformatf("python3 dv/tb/rsc_tb_table_vectors.py %s %0d %s", build_name(), seed, out_dir));
  if (errors != 0 || !read_case("case.txt", 1'b1)) return;
  read_table_results();
  read_hex_rows("outer_a.hex", outer_rows);
  read_hex_rows("inner_a.hex", inner_rows);
  read_hex_rows("outer_b.hex", outer_b);
  read_hex_rows("inner_b.hex", inner_b);
  load_tables(outer_rows, case_get("nu_outer_a"), inner_rows, case_get("nu_inner_a"));
  program_slot(0, case_slot());
  if (slot_n(0) != case_get("n")) fail($sformatf("N %0d here, %0d in the model", slot_n(0), case_get("n")));
  setup_rings(4, 4);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  fast_memory();
  setup_case_rx(0);
  enable(1'b1, 1'b1);
  desc_request_edges.delete();

  // Preamble decodes, then the whole stream
  read_symbols("chan_a.hex", stream_symbols);
  stream_pushed = 0;
  stream_preamble(0);
  push_stream(stream_symbols.size());

  note("job frame 0 of code A decoded while code B is committed");
  first = jobs.size();
  job = table_decode_job(0);
  expect_code(job, 0, 0);
  post(job);
  wait_fetch(first);
  wait_half(1'b0, TABLE_COMMIT_HALF, "inner half of iteration 3");
  commit_code(1, outer_b, inner_b);
  reg_expect(REG_TABLE_STATUS, 32'h33, 32'h33, "TABLE_STATUS right after the commit");
  if (done_ptr > first) fail("the first job completed before the commit, the case is not reached");

  note("job frame 1 queued while the commit is pending, with a slow descriptor read");
  latency = mem.read_latency;
  mem.read_latency = TABLE_DESC_LATENCY;
  job = table_decode_job(1);
  post(job);
  follow_commit(first + 1, 1, 0, table_code);
  mem.read_latency = latency;
  foreach (table_read_values[i])
    if (table_read_edges[i] <= jobs[first].done_cycle && table_read_values[i][5:4] != 2'b11)
      fail($sformatf("TABLE_STATUS 0x%08h at the read of cycle %0d, while the first job is in flight",
                     table_read_values[i], table_read_edges[i]));
  reap(2);
  reg_expect(REG_TABLE_STATUS, 32'h03, 32'h33, "TABLE_STATUS after the commit of code B");

  note("job frame 2 of code B on the new tables");
  job = table_decode_job(2);
  expect_code(job, 2, 1);
  post(job);
  reap(1);

  // Ring SQ_TAIL right after the commit, so that the descriptor is requested during the conversion
  note("code A committed with no job in flight, job frame 3 of code B fetched during the conversion");
  job = table_decode_job(3);
  post(job, 1'b0);
  mem.read_latency = TABLE_DESC_LATENCY;
  commit_code(0, outer_rows, inner_rows);
  ring_tail();
  follow_commit(first + 3, 3, 1, table_code);
  mem.read_latency = latency;
  if (table_code != 1) fail("job frame 3 was not fetched with the commits pending, the case is not reached");
  reap(1);
  reg_expect(REG_TABLE_STATUS, 32'h03, 32'h33, "TABLE_STATUS after the commit of code A");

  note("job frame 4 of code A on the tables committed again");
  job = table_decode_job(4);
  expect_code(job, 4, 0);
  post(job);
  reap(1);
endtask
