// Random job sequences with errors, drawn by dv/tb/rsc_tb_random_err.py

localparam int unsigned ERR_FIELDS = 20;

// Fields of a line of jobs.txt
localparam int unsigned EF_OPCODE = 0;
localparam int unsigned EF_SLOT = 1;
localparam int unsigned EF_MAX_ITER = 2;
localparam int unsigned EF_STOP = 3;
localparam int unsigned EF_GROUP_END = 4;
localparam int unsigned EF_GAP = 5;
localparam int unsigned EF_FAULT = 6;
localparam int unsigned EF_PARAM = 7;
localparam int unsigned EF_FRAME_LO = 10;
localparam int unsigned EF_FRAME_HI = 11;
localparam int unsigned EF_MEMORY = 12;
localparam int unsigned EF_COMMIT_SLOT = 17;
localparam int unsigned EF_COMMIT_DELAY = 18;
localparam int unsigned EF_KIND = 19;

// Faults, as the generator numbers them
localparam int unsigned FAULT_NONE = 0;
localparam int unsigned FAULT_ABORT = 1;
localparam int unsigned FAULT_ABORT_QUEUED = 2;
localparam int unsigned FAULT_DESC = 3;
localparam int unsigned FAULT_BUS_DESC = 4;
localparam int unsigned FAULT_BUS_READ = 5;
localparam int unsigned FAULT_BUS_WRITE = 6;
localparam int unsigned FAULT_BUS_CPL = 7;
localparam int unsigned FAULT_ABORT_IDLE = 8;

localparam int unsigned SPARE_INVALID = 1;
localparam int unsigned SPARE_ODD = 2;

// An abort this close to a boundary may land on either side of it, because the testbench sees the write a cycle or
// two from where the block applies it
localparam longint unsigned ERR_EDGE_CYCLES = 3;

// A DECODE job is dispatched at the earliest nine cycles after its check cycle, which is two cycles after the last
// descriptor beat, and that beat comes at least one cycle after the read address handshake
localparam longint unsigned ERR_DISPATCH_CYCLES = 12;

localparam longint unsigned ERR_SETTLE_CYCLES = 1000;

typedef struct {int f[ERR_FIELDS];} err_line_t;

typedef struct {
  logic [63:0] addr;
  longint unsigned cycle;
} err_injected_t;

typedef struct {
  int unsigned serial;
  longint unsigned cycle;
  string what;
} err_event_t;

// State of the phase, keyed by the job's place in the scoreboard
err_line_t err_info[int];
int unsigned err_number[int];
longint unsigned err_abort_cycle[int];
longint unsigned err_cpl_valid_cycle[int];
longint unsigned err_write_cycle[int];
err_injected_t err_injected[$];
int unsigned err_injected_seen = 0;
error_entry_t err_log[$];
err_event_t err_events[$];
int unsigned err_next_frame;
int unsigned err_sink_next;
int unsigned err_halts;
int unsigned err_threads;
bit err_fast;
string err_folder;

// Record the first completion write request, the first data write and every error response of the memory
always @(posedge clk) begin
  if (rst_n && fetch_ptr != 0) begin
    automatic int serial = int'(fetch_ptr) - 1;
    if (m_axi_awvalid && in_cq(m_axi_awaddr) && !err_cpl_valid_cycle.exists(serial))
      err_cpl_valid_cycle[serial] = cycle;
    if (m_axi_awvalid && m_axi_awready && !in_cq(m_axi_awaddr) && !err_write_cycle.exists(serial))
      err_write_cycle[serial] = cycle;
  end
  if (mem.errors_injected != err_injected_seen) begin
    err_injected_seen = mem.errors_injected;
    err_injected.push_back('{mem.last_injected_addr, mem.last_injected_cycle});
  end
end

function automatic void err_clear();
  err_info.delete();
  err_number.delete();
  err_abort_cycle.delete();
  err_cpl_valid_cycle.delete();
  err_write_cycle.delete();
  err_injected.delete();
  err_log.delete();
  err_events.delete();
  err_next_frame = 0;
  err_halts = 0;
  err_threads = 0;
endfunction

// Take the recorded error response whose burst covers the address range, or fail
function automatic logic [63:0] err_take_injected(logic [63:0] lo, logic [63:0] hi, string what,
                                                  output longint unsigned when);
  foreach (err_injected[i]) begin
    if (err_injected[i].addr <= hi && err_injected[i].addr + 64'(8 * 16) > lo) begin
      logic [63:0] addr = err_injected[i].addr;
      when = err_injected[i].cycle;
      err_injected.delete(i);
      return addr;
    end
  end
  fail($sformatf("%s: no error response seen in 0x%016h to 0x%016h", what, lo, hi));
  when = 0;
  return '0;
endfunction

function automatic void err_expect_log(logic [3:0] source, logic [7:0] code, int unsigned serial,
                                       logic [31:0] tag, logic [63:0] addr);
  error_entry_t entry;
  entry.source = source;
  entry.code = code;
  entry.sq_index = jobs[serial].index;
  entry.tag = tag;
  entry.addr = addr;
  err_log.push_back(entry);
endfunction

function automatic void err_expect_idle_fields(int unsigned serial);
  jobs[serial].check_iters = 1'b1;
  jobs[serial].iters = 0;
  jobs[serial].check_corrected = 1'b1;
  jobs[serial].corrected = 0;
  jobs[serial].check_sync = 1'b1;
  jobs[serial].sync_valid = 1'b0;
  jobs[serial].sync_offset = 0;
  jobs[serial].inverted = 1'b0;
  jobs[serial].flywheel = 1'b0;
endfunction

function automatic void err_expect_frame_sync(int unsigned serial, bit inverted);
  jobs[serial].check_sync = 1'b1;
  jobs[serial].sync_valid = 1'b1;
  jobs[serial].sync_offset = 0;
  jobs[serial].inverted = inverted;
  jobs[serial].flywheel = 1'b0;
endfunction

// Outcome the specification allows for an abort: 0 no effect, 1 ABORTED, 2 either
function automatic int err_abort_rule(int unsigned serial, output string reason);
  longint unsigned applied;
  longint unsigned fetched = jobs[serial].fetch_cycle;
  longint unsigned previous = (serial == 0) ? 0 : jobs[serial-1].done_cycle;
  longint unsigned started = err_cpl_valid_cycle.exists(serial) ? err_cpl_valid_cycle[serial] : '1;
  if (!err_abort_cycle.exists(serial)) begin
    reason = "the abort was written after the completion";
    return 0;
  end
  applied = err_abort_cycle[serial];
  if (applied + ERR_EDGE_CYCLES < previous) begin
    reason = $sformatf("abort at %0d while the job before was in flight, up to %0d", applied, previous);
    return 0;
  end
  if (started != '1 && applied >= started + ERR_EDGE_CYCLES) begin
    reason = $sformatf("abort at %0d after the completion write started at %0d", applied, started);
    return 0;
  end
  if (applied >= fetched + ERR_EDGE_CYCLES && fetched != 0 && (started == '1 || applied + ERR_EDGE_CYCLES < started))
  begin
    reason = $sformatf("abort at %0d, job fetched at %0d, completion write from %0d", applied, fetched, started);
    return 1;
  end
  reason = $sformatf("abort at %0d near a boundary (job before done at %0d, fetched at %0d, completion write from %0d)",
                     applied, previous, fetched, started);
  return 2;
endfunction

// Expected results of one DECODE job on a frame, and corrected_bits after each inner half where the job may stop
// early, from the model's file
function automatic bit err_model_result(int unsigned number, int unsigned frame, output int result[5],
                                        output logic [63:0] words[$], output int counts[$]);
  int fd = $fopen(case_path($sformatf("%s/job%0d_frame%0d.txt", err_folder, number, frame)), "r");
  int got = 0;
  int value;
  counts.delete();
  if (fd == 0) begin
    fail($sformatf("job %0d: no model result for frame %0d", number, frame));
    return 1'b0;
  end
  for (int i = 0; i < 5; i++) got += $fscanf(fd, "%d", result[i]);
  while ($fscanf(fd, "%d", value) == 1) counts.push_back(value);
  $fclose(fd);
  read_words($sformatf("%s/job%0d_frame%0d.hex", err_folder, number, frame), words);
  return got == 5;
endfunction

// corrected_bits of a job that stopped early after iters_used iterations counts the last completed inner half: that of
// iters_used, or of the next iteration when the stop came in its outer half or after it overlapped the decision pass
function automatic void err_check_corrected(string who, int counts[$], completion_rec_t rec);
  int unsigned low;
  int unsigned high;
  if (counts.size() == 0 || rec.iters > counts.size()) begin
    fail($sformatf("%s: no model count of corrected bits after %0d iterations", who, rec.iters));
    return;
  end
  low = (rec.iters == 0) ? 0 : counts[rec.iters-1];
  high = (rec.iters < counts.size()) ? counts[rec.iters] : low;
  if (rec.corrected != low && rec.corrected != high) begin
    fail($sformatf("%s: stopped after %0d iterations with corrected_bits %0d, the model gives %0d or %0d", who,
                   rec.iters, rec.corrected, low, high));
  end else begin
    note($sformatf("%s: corrected_bits %0d after %0d iterations, the model gives %0d or %0d", who, rec.corrected,
                   rec.iters, low, high));
  end
endfunction

// Fill in the expected results of a drawn job once its completion shows how its fault landed
function automatic void err_resolve(int unsigned serial, completion_rec_t rec);
  err_line_t line;
  int unsigned number;
  int unsigned fault;
  bit is_decode;
  bit aborted = 1'b0;
  string who;
  string reason;
  longint unsigned when;
  logic [63:0] addr;

  if (!err_info.exists(serial)) return;
  line = err_info[serial];
  number = err_number[serial];
  fault = line.f[EF_FAULT];
  is_decode = line.f[EF_KIND] == OP_DECODE;
  who = $sformatf("job %0d (drawn job %0d)", jobs[serial].index, number);
  jobs[serial].check_iters = 1'b0;
  jobs[serial].check_corrected = 1'b0;
  jobs[serial].check_sync = 1'b0;
  jobs[serial].check_data = 1'b0;
  jobs[serial].status_mask = is_decode ? status_bit(ST_OK) | status_bit(ST_CRC_FAIL) : status_bit(ST_OK);

  // Outcomes fixed by the fault alone
  case (fault)
    FAULT_DESC: begin
      jobs[serial].status_mask = status_bit(ST_DESC_ERR);
      err_expect_idle_fields(serial);
      err_expect_log(ERR_SRC_DESC, 8'(line.f[EF_PARAM]), serial, jobs[serial].tag, SQ_BASE + 64'(32 * jobs[serial].index));
    end
    FAULT_BUS_DESC: begin
      jobs[serial].status_mask = status_bit(ST_BUS_ERR);
      jobs[serial].tag_zero = 1'b1;
      err_expect_idle_fields(serial);
      addr = err_take_injected(SQ_BASE + 64'(32 * jobs[serial].index), SQ_BASE + 64'(32 * jobs[serial].index) + 31, who,
                               when);
      err_expect_log(ERR_SRC_BUS, {2'b00, BUS_KIND_DESC, 2'b00, 2'(line.f[EF_PARAM])}, serial, 32'h0,
                     SQ_BASE + 64'(32 * jobs[serial].index));
      err_events.push_back('{serial, when, "error response on the descriptor read"});
    end
    FAULT_BUS_READ: begin
      logic [63:0] target = jobs[serial].in_addr + 64'(8 * line.f[EF_PARAM+1]);
      jobs[serial].status_mask = status_bit(ST_BUS_ERR);
      err_expect_idle_fields(serial);
      addr = err_take_injected(target, target + 7, who, when);
      err_expect_log(ERR_SRC_BUS, {2'b00, BUS_KIND_READ, 2'b00, 2'(line.f[EF_PARAM])}, serial, jobs[serial].tag, addr);
      err_events.push_back('{serial, when, "error response on a data read"});
    end
    FAULT_ABORT, FAULT_ABORT_QUEUED: begin
      int rule = err_abort_rule(serial, reason);
      aborted = rec.status == ST_ABORTED;
      if (rule == 0 && aborted) fail($sformatf("%s: completed aborted, but the abort must have no effect: %s", who, reason));
      if (rule == 1 && !aborted)
        fail($sformatf("%s: completed %s, but the abort must stop it: %s", who, status_name(rec.status), reason));
      if (aborted) note($sformatf("%s: abort took effect (%s)", who, reason));
      else note($sformatf("%s: abort had no effect (%s)", who, reason));
      if (aborted) begin
        jobs[serial].status_mask = status_bit(ST_ABORTED);
        err_events.push_back('{serial, err_abort_cycle[serial], "abort"});
      end
    end
    FAULT_ABORT_IDLE: begin
      if (rec.status == ST_ABORTED) fail($sformatf("%s: aborted by an ABORT write without VALID or naming another job", who));
    end
    default: ;
  endcase

  // A DECODE job takes the next frame unless it ended before its dispatch
  if (is_decode && line.f[EF_FRAME_LO] >= 0) begin
    bit taken = !aborted || rec.sync_valid;
    if (aborted && !taken && err_write_cycle.exists(serial) &&
        err_write_cycle[serial] + ERR_EDGE_CYCLES < err_abort_cycle[serial])
      fail($sformatf("%s: aborted before dispatch, but it wrote data at %0d before the abort at %0d", who,
                     err_write_cycle[serial], err_abort_cycle[serial]));
    if (aborted && taken && err_abort_cycle[serial] + ERR_EDGE_CYCLES < jobs[serial].fetch_cycle + ERR_DISPATCH_CYCLES)
      fail($sformatf("%s: aborted at %0d after dispatch, but the earliest dispatch is at %0d", who, err_abort_cycle[serial],
                     jobs[serial].fetch_cycle + ERR_DISPATCH_CYCLES));
    if (!taken) begin
      err_expect_idle_fields(serial);
      note($sformatf("%s: aborted before dispatch, frame %0d left for the next DECODE", who, err_next_frame));
    end else begin
      int result[5];
      int counts[$];
      logic [63:0] words[$];
      int unsigned frame = err_next_frame;
      err_next_frame++;
      if (int'(frame) < line.f[EF_FRAME_LO] || int'(frame) > line.f[EF_FRAME_HI]) begin
        fail($sformatf("%s: takes frame %0d, the draw allows %0d to %0d", who, frame, line.f[EF_FRAME_LO],
                       line.f[EF_FRAME_HI]));
      end else if (fault == FAULT_DESC) begin
        note($sformatf("%s: slot %0d is not the receive slot, frame %0d released", who, line.f[EF_SLOT], frame));
      end else if (err_model_result(number, frame, result, words, counts)) begin
        // result: check, status, iterations, corrected bits, inverted
        note($sformatf("%s: frame %0d, model %s after %0d iterations", who, frame, status_name(8'(result[1])),
                       result[2]));
        if (result[0] != 0) err_expect_frame_sync(serial, result[4][0]);
        if (aborted) begin
          jobs[serial].check_iters = 1'b0;
          if (rec.iters > result[2] || rec.iters > line.f[EF_MAX_ITER])
            fail($sformatf("%s: aborted with iters_used %0d, the model ran %0d", who, rec.iters, result[2]));
          else if (result[0] != 0) err_check_corrected(who, counts, rec);
          if (err_write_cycle.exists(serial) && err_write_cycle[serial] + ERR_EDGE_CYCLES < err_abort_cycle[serial] &&
              rec.iters == 0)
            fail($sformatf("%s: aborted with iters_used 0 after its first data write at %0d", who,
                           err_write_cycle[serial]));
        end else if (fault == FAULT_BUS_WRITE && line.f[EF_PARAM+2] <= result[2]) begin
          logic [63:0] target = jobs[serial].out_addr + 64'(8 * line.f[EF_PARAM+1]);
          jobs[serial].status_mask = status_bit(ST_BUS_ERR);
          jobs[serial].check_iters = 1'b1;
          jobs[serial].iters = line.f[EF_PARAM+2];
          if (result[0] != 0 && rec.status == ST_BUS_ERR && rec.iters == line.f[EF_PARAM+2])
            err_check_corrected(who, counts, rec);
          addr = err_take_injected(target, target + 7, who, when);
          err_expect_log(ERR_SRC_BUS, {2'b00, BUS_KIND_WRITE, 2'b00, 2'(line.f[EF_PARAM])}, serial, jobs[serial].tag,
                         addr);
          err_events.push_back('{serial, when, "error response on a data write"});
        end else begin
          if (fault == FAULT_BUS_WRITE)
            note($sformatf("%s: the write error was due in pass %0d, the job stops after %0d", who,
                           line.f[EF_PARAM+2], result[2]));
          if (result[0] != 0) begin
            jobs[serial].status_mask = 8'(1) << result[1];
            jobs[serial].check_iters = 1'b1;
            jobs[serial].iters = result[2];
            jobs[serial].check_corrected = 1'b1;
            jobs[serial].corrected = result[3];
            jobs[serial].check_data = 1'b1;
            jobs[serial].data = words;
          end
        end
      end
    end
  end else if (aborted) begin
    err_expect_idle_fields(serial);
  end

  // A failed completion write adds its own entry after the job's
  if (fault == FAULT_BUS_CPL) begin
    err_expect_log(ERR_SRC_CPL_WRITE, rec.status, serial, jobs[serial].tag,
                   CQ_BASE + 64'(16 * (serial % (1 << cq_log2))));
    void'(err_take_injected(CQ_BASE + 64'(16 * (serial % (1 << cq_log2))),
                            CQ_BASE + 64'(16 * (serial % (1 << cq_log2))) + 15, who, when));
  end
endfunction

// Release the rings after a completion write error, checking the halt first
task automatic err_release_halt();
  int unsigned serial = done_ptr;
  note($sformatf("completion write of job %0d failed, rings should halt", serial < jobs.size() ? jobs[serial].index : 0));
  reg_poll(REG_STATUS, 32'h2, 32'h2, 5000, "halt after the completion write error");
  reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "IRQ_STATUS.HALT after the completion write error");
  if (irq !== 1'b1) fail("irq low while halted");
  wait_cycles(300);
  reg_expect(REG_STATUS, 32'h2, 32'h2, "STATUS.HALTED 300 cycles later");
  reg_write(REG_IRQ_STATUS, 32'h4);
  reg_write(REG_HALT_CLEAR, 32'h1);
  err_halts++;
  note("HALT_CLEAR written");
endtask

// Reap completions, resolving each drawn job first and releasing the rings after a completion write error
task automatic err_reap(int unsigned count, longint unsigned limit = 3_000_000);
  logic [31:0] tail;
  longint unsigned start = cycle;
  int unsigned got = 0;
  int unsigned size = 1 << cq_log2;
  while (got < count) begin
    reg_read(REG_CQ_TAIL, tail);
    while (cq_head != tail[15:0] && got < count) begin
      completion_rec_t rec = read_completion(cq_head);
      if (reap_ptr >= jobs.size()) begin
        fail($sformatf("completion at entry %0d with no job posted (sq_index %0d)", cq_head, rec.sq_index));
      end else begin
        err_resolve(reap_ptr, rec);
        check_completion(reap_ptr, rec);
        reap_ptr++;
      end
      mem.fill(CQ_BASE + 64'(16 * cq_head), 2, POISON);
      cq_head = (cq_head + 1) % size;
      got++;
      reg_write(REG_CQ_HEAD, 32'(cq_head));
    end
    if (cpl_failures != err_halts) err_release_halt();
    if (got < count) begin
      if (cycle - start > limit) begin
        fail($sformatf("only %0d of %0d completions after %0d cycles", got, count, limit));
        break;
      end
      wait_cycles(32);
    end
  end
endtask

// Write the drawn ABORT: after the job's fetch, while it is queued behind the job before it, or one that must
// have no effect
task automatic err_abort_thread(int unsigned serial, int unsigned fault, int unsigned delay, int unsigned variant,
                                bit behind);
  int unsigned index = jobs[serial].index;
  if (fault == FAULT_ABORT_QUEUED) begin
    if (behind) begin
      wait_fetch(serial - 1);
      wait_cycles(delay);
    end
  end else begin
    wait_fetch(serial);
    wait_cycles(delay);
  end
  if (fault == FAULT_ABORT_IDLE && variant == 0) begin
    abort_job(index, 1'b0);
    note($sformatf("ABORT of job %0d without VALID written %0d cycles after its fetch", index, delay));
  end else if (fault == FAULT_ABORT_IDLE) begin
    index = (index + (1 << sq_log2) - 1) % (1 << sq_log2);
    abort_job(index);
    note($sformatf("ABORT of job %0d written %0d cycles after the fetch of job %0d", index, delay, jobs[serial].index));
  end else begin
    abort_job(index);
    err_abort_cycle[serial] = cycle - 1;
    if (fault == FAULT_ABORT_QUEUED) note($sformatf("ABORT of job %0d written while it was queued", index));
    else note($sformatf("ABORT of job %0d written %0d cycles after its fetch", index, delay));
  end
  err_threads--;
endtask

// Commit a slot again with the same fields, which keeps its generation, so no job may notice
task automatic err_recommit(int unsigned slot);
  logic [11:0] base = REG_SLOT_BASE + REG_SLOT_STRIDE * 12'(slot);
  logic [31:0] status_old;
  logic [31:0] status_new;
  int role = case_get($sformatf("spare%0d", slot), 0);
  reg_read(base + SLOT_STATUS, status_old);
  program_slot(slot, phase_slot(slot), role != SPARE_INVALID, role != SPARE_ODD);
  reg_read(base + SLOT_STATUS, status_new);
  if (status_new[15:8] != status_old[15:8])
    fail($sformatf("slot %0d generation %0d after a commit from %0d", slot, status_new[15:8], status_old[15:8]));
endtask

task automatic err_commit_thread(int unsigned slots_q[$], int unsigned delays_q[$]);
  longint unsigned start = cycle;
  foreach (slots_q[i]) begin
    while (cycle < start + delays_q[i]) @(posedge clk);
    note($sformatf("slot %0d committed again while jobs run", slots_q[i]));
    err_recommit(slots_q[i]);
  end
  err_threads--;
endtask

// A whole frame without the error flag, bit for bit
function automatic bit err_same_frame(int unsigned index, bit expected[$]);
  if (sink.frame_error[index] || sink.frame_length(index) != expected.size()) return 1'b0;
  foreach (expected[i]) if (sink.frame_bit(index, i) != expected[i]) return 1'b0;
  return 1'b1;
endfunction

// A frame cut short by an end beat, the bits before it a prefix of the expected frame
function automatic bit err_ended_frame(int unsigned index, bit expected[$]);
  int unsigned length = sink.frame_length(index);
  if (!sink.frame_error[index] || length == 0 || length > expected.size()) return 1'b0;
  if (sink.frame_bit(index, length - 1) != 1'b0) return 1'b0;
  for (int unsigned b = 0; b + 1 < length; b++) if (sink.frame_bit(index, b) != expected[b]) return 1'b0;
  return 1'b1;
endfunction

// Frames of the group's ENCODE jobs, in order, by how each job completed
task automatic err_check_frames(int unsigned serials[$]);
  bit frame[$];
  foreach (serials[i]) begin
    int unsigned serial = serials[i];
    string what = $sformatf("ENCODE job %0d (drawn job %0d)", jobs[serial].index, err_number[serial]);
    if (err_info[serial].f[EF_KIND] != OP_ENCODE) continue;
    if (jobs[serial].status != ST_OK && jobs[serial].status != ST_ABORTED) continue;
    read_frame_bits($sformatf("%s/frame%0d.txt", err_folder, err_number[serial]), frame);
    if (jobs[serial].status == ST_OK) begin
      check_frame(err_sink_next, frame, 1'b0, what);
      err_sink_next++;
    end else if (err_sink_next < sink.frames() && err_ended_frame(err_sink_next, frame)) begin
      note($sformatf("%s: aborted after %0d code bits, ended with an end beat", what,
                     sink.frame_length(err_sink_next) - 1));
      err_sink_next++;
    end else if (err_sink_next < sink.frames() && err_same_frame(err_sink_next, frame)) begin
      note($sformatf("%s: aborted after its last beat, frame %0d complete", what, err_sink_next));
      err_sink_next++;
    end else begin
      note($sformatf("%s: aborted before its first beat", what));
    end
  end
  if (sink.frames() != err_sink_next) begin
    fail($sformatf("%0d modulator frames, the group's ENCODE jobs account for %0d", sink.frames(), err_sink_next));
    for (int unsigned f = err_sink_next; f < sink.frames(); f++)
      note($sformatf("frame %0d not accounted for: %0d beats, tuser %0d", f, sink.frame_length(f), sink.frame_error[f]));
    err_sink_next = sink.frames();
  end
endtask

// Error log entries of the group, the first four kept and the rest dropped
task automatic err_check_log();
  logic [31:0] value;
  int unsigned kept = (err_log.size() > 4) ? 4 : err_log.size();
  reg_read(REG_ERR_COUNT, value);
  if (value[2:0] != kept || int'(value[31:16]) != err_log.size() - kept)
    fail($sformatf("ERR_COUNT 0x%08h, expected level %0d and %0d dropped", value, kept, err_log.size() - kept));
  for (int unsigned i = 0; i < kept; i++) begin
    error_entry_t entry;
    int unsigned level;
    pop_error(entry, level);
    if (level == 0 || entry.source != err_log[i].source || entry.code != err_log[i].code ||
        entry.sq_index != err_log[i].sq_index || entry.tag != err_log[i].tag || entry.addr != err_log[i].addr)
      fail($sformatf(
           "error log entry %0d: source %0d code 0x%02h job %0d tag 0x%08h addr 0x%016h, expected %0d 0x%02h %0d 0x%08h 0x%016h",
           i, entry.source, entry.code, entry.sq_index, entry.tag, entry.addr, err_log[i].source, err_log[i].code,
           err_log[i].sq_index, err_log[i].tag, err_log[i].addr));
    else
      note($sformatf("error log: source %0d code 0x%02h job %0d as expected", entry.source, entry.code, entry.sq_index));
  end
  reg_write(REG_ERR_POP, 32'h2);
  reg_expect(REG_ERR_COUNT, 0, '1, "ERR_COUNT after the group's entries");
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_CPL] || value[IRQ_ERR] != (err_log.size() != 0) || value[IRQ_HALT] || value[IRQ_PARITY])
    fail($sformatf("IRQ_STATUS 0x%08h after the group, %0d error log entries", value, err_log.size()));
  reg_write(REG_IRQ_STATUS, 32'h1f);
  err_log.delete();
endtask

// Completion and next fetch within the recovery bound, where memory answers within 40 cycles
function automatic void err_check_recovery();
  foreach (err_events[i]) begin
    err_event_t e = err_events[i];
    string what = $sformatf("job %0d, %s", jobs[e.serial].index, e.what);
    if (!err_fast) begin
      note($sformatf("%s: completion %0d cycles after the event, slow memory so not bounded", what,
                     jobs[e.serial].done_cycle - e.cycle));
      continue;
    end
    check_recovery(what, e.cycle, e.serial, e.serial + 1 < jobs.size() && err_info.exists(e.serial + 1) &&
                   jobs[e.serial+1].fetch_cycle != 0 && jobs[e.serial+1].fetch_cycle > jobs[e.serial].done_cycle);
  end
  err_events.delete();
endfunction

// One configuration with its drawn jobs and faults
task automatic random_err_phase(string folder);
  logic [6:0] symbols[$];
  logic [63:0] words[$];
  err_line_t lines[$];
  int fd;
  int unsigned rx_slot;
  int unsigned pre_len;
  int unsigned start_sent;
  int unsigned captured;
  int unsigned tally[8];
  int unsigned iterations;
  job_t job;
  logic [31:0] value;

  err_clear();
  err_folder = folder;
  if (!read_case({folder, "/case.txt"}, 1'b1)) begin
    fail($sformatf("no settings in %s", case_path(folder)));
    return;
  end
  rx_slot = case_get("rx_slot");

  // Tables, the slots of the jobs and the spare slots
  read_hex_rows({folder, "/outer.hex"}, outer_rows);
  read_hex_rows({folder, "/inner.hex"}, inner_rows);
  load_tables(outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"));
  for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
    int role = case_get($sformatf("spare%0d", s), 0);
    if (case_values.exists($sformatf("slot%0d_k", s))) begin
      program_slot(s, phase_slot(s), role != SPARE_INVALID, role != SPARE_ODD);
      if (slot_n(s) != case_get($sformatf("slot%0d_n", s)))
        fail($sformatf("slot %0d: N %0d here, %0d in the model", s, slot_n(s), case_get($sformatf("slot%0d_n", s))));
    end
  end
  setup_rings(case_get("sq_log2"), case_get("cq_log2"));
  reg_write(REG_IRQ_ENABLE, 32'h1f);

  // Receive path
  reg_write(REG_RX_CHAN, 32'(case_get("enable_a")) | (32'(case_get("enable_b")) << 1) | (32'(case_get("weight_a"
            )) << 8) | (32'(case_get("weight_b")) << 12));
  reg_write(REG_RX_SLOT, 32'(rx_slot));
  reg_write(REG_MARKER_LO, 32'(case_get("marker_lo")));
  reg_write(REG_MARKER_HI, 32'(case_get("marker_hi")));
  reg_write(REG_SYNC_THRESH, 32'(case_get("acquire")) | (32'(case_get("track")) << 16));
  reg_write(REG_FLYWHEEL, 32'(case_get("misses")));
  src_a.gap_pct = case_get("gap_a");
  src_b.gap_pct = case_get("gap_b");
  start_sent = (case_get("enable_a") != 0) ? src_a.sent : src_b.sent;
  enable(1'b1, 1'b1);

  // Queue the stream with the drawn slip or inversion
  read_symbols({folder, "/pre_a.hex"}, symbols);
  pre_len = symbols.size();
  foreach (symbols[i]) src_a.queue.push_back(symbols[i]);
  read_symbols({folder, "/pre_b.hex"}, symbols);
  foreach (symbols[i]) src_b.queue.push_back(symbols[i]);
  read_symbols({folder, "/chan_a.hex"}, symbols);
  foreach (symbols[i]) src_a.queue.push_back(symbols[i]);
  read_symbols({folder, "/chan_b.hex"}, symbols);
  foreach (symbols[i]) src_b.queue.push_back(symbols[i]);
  if (case_values.exists("slip_frame")) begin
    int unsigned position = pre_len + case_get("slip_frame") * case_get("frame_len") + case_get("slip_offset");
    int shift = case_get("slip_shift_biased") - 16;
    if (case_get("slip_channel") == 0) src_a.slip(position, shift);
    else src_b.slip(position, shift);
  end
  if (case_values.exists("invert_frame")) begin
    int unsigned first = pre_len + case_get("invert_frame") * case_get("frame_len");
    if (case_get("invert_channel") == 0) src_a.invert(first, src_a.queue.size());
    else src_b.invert(first, src_b.queue.size());
  end

  // Preamble frames go to decodes that the extrinsic monitor checks on the LLRs read
  count_preamble(start_sent, pre_len, captured);
  note($sformatf("random_err: %0d of %0d preamble frames captured", captured, case_get("preamble")));
  for (int unsigned i = 0; i < captured; i++) begin
    job = new_job(OP_DECODE, rx_slot, 1, 2'b00);
    job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
    job.check_iters = 1'b1;
    job.iters = 1;
    post(job);
  end
  if (captured != 0) reap(captured);
  reg_write(REG_IRQ_STATUS, 32'h1f);
  err_sink_next = sink.frames();

  // Drawn jobs
  fd = $fopen(case_path({folder, "/jobs.txt"}), "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s/jobs.txt", folder));
    return;
  end
  for (int j = 0; j < case_get("jobs"); j++) begin
    err_line_t line;
    int got = 0;
    for (int i = 0; i < ERR_FIELDS; i++) got += $fscanf(fd, "%d", line.f[i]);
    if (got != ERR_FIELDS) begin
      fail($sformatf("%s/jobs.txt line %0d unreadable", folder, j + 1));
      break;
    end
    lines.push_back(line);
  end
  $fclose(fd);

  for (int first = 0; first < lines.size();) begin
    int last = first;
    int unsigned serials[$];
    int unsigned commit_slots[$];
    int unsigned commit_delays[$];
    int memory[5];
    while (last + 1 < lines.size() && lines[last].f[EF_GROUP_END] == 0) last++;

    // Apply the group's memory and modulator settings
    for (int i = 0; i < 5; i++) memory[i] = lines[first].f[EF_MEMORY+i];
    mem.read_latency = memory[0];
    mem.write_latency = memory[1];
    mem.ready_pct = memory[2];
    mem.valid_pct = memory[3];
    sink.ready_pct = memory[4];
    err_fast = memory[0] <= case_get("fast_latency") && memory[1] <= case_get("fast_latency") &&
               memory[2] == 100 && memory[3] == 100 && memory[4] == 100;
    note($sformatf("random_err: jobs %0d to %0d, memory latency %0d/%0d, ready %0d%%, valid %0d%%, modulator %0d%%",
                   first, last, memory[0], memory[1], memory[2], memory[3], memory[4]));

    // Post the group with its faults in place
    for (int j = first; j <= last; j++) begin
      err_line_t line = lines[j];
      int unsigned serial = jobs.size();
      job = new_job(8'(line.f[EF_OPCODE]), line.f[EF_SLOT], line.f[EF_MAX_ITER], 2'(line.f[EF_STOP]));
      job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL) | status_bit(ST_ABORTED) | status_bit(ST_BUS_ERR);
      if (line.f[EF_KIND] == OP_ENCODE) begin
        read_words($sformatf("%s/source%0d.hex", folder, j), words);
        foreach (words[i]) mem.poke(job.in_addr + 64'(8 * i), words[i]);
      end
      case (line.f[EF_FAULT])
        FAULT_DESC: begin
          job.status_mask = status_bit(ST_DESC_ERR);
          if (line.f[EF_PARAM+1] == 0) job.out_addr += 64'(line.f[EF_PARAM+2]);
          else job.in_addr += 64'(line.f[EF_PARAM+2]);
        end
        FAULT_BUS_DESC: begin
          logic [63:0] entry = SQ_BASE + 64'(32 * sq_tail);
          job.tag_zero = 1'b1;
          mem.inject_error(1'b0, entry, entry + 31, 2'(line.f[EF_PARAM]), 1);
        end
        FAULT_BUS_READ: begin
          logic [63:0] target = job.in_addr + 64'(8 * line.f[EF_PARAM+1]);
          mem.inject_error(1'b0, target, target + 7, 2'(line.f[EF_PARAM]), 1);
        end
        FAULT_BUS_WRITE: begin
          logic [63:0] target = job.out_addr + 64'(8 * line.f[EF_PARAM+1]);
          mem.inject_error(1'b1, target, target + 7, 2'(line.f[EF_PARAM]), line.f[EF_PARAM+2]);
        end
        FAULT_BUS_CPL: begin
          logic [63:0] entry = CQ_BASE + 64'(16 * (serial % (1 << cq_log2)));
          mem.inject_error(1'b1, entry, entry + 15, 2'(line.f[EF_PARAM]), 1);
        end
        default: ;
      endcase
      err_info[serial] = line;
      err_number[serial] = j;
      post(job, 1'b0);
      serials.push_back(serial);
      if (line.f[EF_COMMIT_SLOT] >= 0) begin
        int unsigned at = 0;
        while (at < commit_delays.size() && commit_delays[at] <= line.f[EF_COMMIT_DELAY]) at++;
        commit_slots.insert(at, line.f[EF_COMMIT_SLOT]);
        commit_delays.insert(at, line.f[EF_COMMIT_DELAY]);
      end
    end
    ring_tail();

    // Aborts and slot commits run beside the reaping
    foreach (serials[i]) begin
      automatic int unsigned serial = serials[i];
      automatic err_line_t line = err_info[serial];
      automatic bit behind = i != 0;
      if (line.f[EF_FAULT] inside {FAULT_ABORT, FAULT_ABORT_QUEUED, FAULT_ABORT_IDLE}) begin
        err_threads++;
        fork
          err_abort_thread(serial, line.f[EF_FAULT], line.f[EF_PARAM], line.f[EF_PARAM+1], behind);
        join_none
      end
    end
    if (commit_slots.size() != 0) begin
      err_threads++;
      fork
        err_commit_thread(commit_slots, commit_delays);
      join_none
    end
    err_reap(serials.size());
    while (err_threads != 0) @(posedge clk);
    wait_cycles(ERR_SETTLE_CYCLES);

    // Frames, error log, interrupts and recovery of the group
    err_check_frames(serials);
    err_check_log();
    err_check_recovery();
    if (err_injected.size() != 0)
      fail($sformatf("%0d error responses not accounted for, the first at 0x%016h", err_injected.size(),
                     err_injected[0].addr));
    err_injected.delete();
    mem.clear_errors();
    wait_cycles(lines[last].f[EF_GAP]);
    first = last + 1;
  end

  // Counters against the completions reaped
  tally = '{default: 0};
  iterations = 0;
  foreach (jobs[i]) begin
    if (jobs[i].status <= ST_DESC_ERR) tally[jobs[i].status]++;
    iterations += jobs[i].iters_used;
  end
  for (int s = 0; s <= ST_DESC_ERR; s++)
    reg_expect(REG_STAT_BASE + 12'(4 * s), tally[s], '1, $sformatf("completion counter of status %s", status_name(8'(s))));
  reg_expect(REG_STAT_ITERATIONS, iterations, '1, "STAT_ITERATIONS");
  reg_read(REG_STAT_FRAMES, value);
  note($sformatf("random_err: %0d frames captured, %0d taken by the drawn jobs", value, err_next_frame));
endtask

// Phases drawn from the seed, with a reset between them
task automatic test_random_err();
  int unsigned phases;
  note($sformatf("random_err: draw seed %0d", seed));
  fork
    random_progress();
  join_none
  run_script($sformatf("python3 dv/tb/rsc_tb_random_err.py %s %0d %s", build_name(), seed, out_dir));
  if (errors != 0 || !read_case("random.txt", 1'b1)) begin
    if (errors == 0) fail("no random.txt from the generator");
    return;
  end
  phases = case_get("phases");
  for (int p = 0; p < int'(phases); p++) begin
    if (p != 0) begin
      note($sformatf("random_err: reset before phase %0d", p));
      src_a.flush();
      src_b.flush();
      mem.clear_errors();
      apply_reset(10);
    end
    note($sformatf("random_err: phase %0d", p));
    random_err_phase($sformatf("p%0d", p));
  end
endtask
