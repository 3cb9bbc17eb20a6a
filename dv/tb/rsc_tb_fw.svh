// Firmware tasks, monitors and scoreboard

// Memory layout
localparam logic [63:0] SQ_BASE = 64'h0000_0001_1000_0000;
localparam logic [63:0] CQ_BASE = 64'h0000_0001_2000_0000;
localparam logic [63:0] DATA_BASE = 64'h0000_0002_0000_0F40;
localparam logic [63:0] DATA_STRIDE = 64'h0000_0000_0000_1000;
localparam logic [63:0] SOURCE_BASE = 64'h0000_0003_0000_0FC0;
localparam logic [63:0] POISON = 64'h5a5a_a5a5_5a5a_a5a5;
localparam logic [63:0] TB_MARKER = 64'h0347_76C7_2728_95B0;
localparam int unsigned RECOVERY_LIMIT = 256;

// Slot and job records
typedef struct {
  int unsigned k;
  int unsigned period;
  logic [15:0] mask;
  int unsigned f1;
  int unsigned f2;
  int unsigned crc_len;
  logic [31:0] crc_poly;
  int unsigned scale;
  int unsigned algorithm;
} slot_t;

typedef struct {
  int unsigned index;
  logic [7:0] opcode;
  int unsigned slot;
  int unsigned max_iter;
  logic [1:0] stop;
  logic [31:0] tag;
  logic [63:0] out_addr;
  logic [63:0] in_addr;
  // Expected results, each checked only when its flag is set
  logic [7:0] status_mask;
  bit tag_zero;
  bit check_iters;
  int unsigned iters;
  bit check_corrected;
  int unsigned corrected;
  bit check_sync;
  int sync_offset;
  bit sync_valid;
  bit inverted;
  bit flywheel;
  bit check_data;
  logic [63:0] data[$];
  // Address ranges the job may touch, end exclusive
  logic [63:0] write_lo;
  logic [63:0] write_hi;
  logic [63:0] read_lo;
  logic [63:0] read_hi;
  // Observed
  longint unsigned fetch_cycle;
  longint unsigned done_cycle;
  logic [7:0] status;
  int unsigned iters_used;
  int unsigned corrected_bits;
} job_t;

typedef struct {
  logic [7:0] status;
  logic [31:0] tag;
  int unsigned iters;
  int unsigned sq_index;
  int unsigned corrected;
  int sync_offset;
  bit sync_valid;
  bit inverted;
  bit flywheel;
} completion_rec_t;

slot_t slots[NUM_SLOTS];
job_t jobs[$];
int unsigned sq_log2;
int unsigned cq_log2;
int unsigned sq_tail;
int unsigned cq_head;
int unsigned fetch_ptr;
int unsigned done_ptr;
int unsigned reap_ptr;
int unsigned cq_written;
int unsigned cpl_outstanding;
bit cpl_rewrite_due;
int unsigned cpl_failed_index;
int unsigned cpl_failures;
bit rings_set;
int unsigned job_serial;
longint unsigned cpl_aw_cycles[$];
longint unsigned fetch_cycles[$];
longint unsigned cpl_done_cycles[$];
event cpl_aw_seen;
event fetch_seen;
event cpl_done_seen;
int unsigned write_kind_q[$];

localparam int unsigned KIND_DATA = 0;
localparam int unsigned KIND_CPL = 1;

// Reporting
function automatic void fail(string message);
  $display("FAIL [%0d] %s", cycle, message);
  errors++;
endfunction

function automatic void note(string message);
  $display("[%0d] %s", cycle, message);
endfunction

// Print status names in lower case, because a log line with the upper-case word for a failure fails the run
function automatic string status_name(logic [7:0] status);
  case (status)
    ST_OK: return "ok";
    ST_CRC_FAIL: return "crc_fail";
    ST_SYNC_LOST: return "sync_lost";
    ST_PARITY: return "parity";
    ST_BUS_ERR: return "bus_err";
    ST_ABORTED: return "aborted";
    ST_DESC_ERR: return "desc_err";
    default: return $sformatf("0x%02h", status);
  endcase
endfunction

function automatic logic [7:0] status_bit(status_e status);
  return 8'(1) << status;
endfunction

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

// Code parameters computed from the slot
function automatic int unsigned crc_bits(int unsigned crc_len);
  case (crc_len)
    1: return 16;
    2: return 24;
    3: return 32;
    default: return 0;
  endcase
endfunction

function automatic int unsigned kept_bits(int unsigned k, int unsigned period, logic [15:0] mask);
  int unsigned n = 0;
  for (int unsigned step = 0; step < k + TAIL_STEPS; step++) begin
    int unsigned phase = 2 * (step % period);
    n += int'(mask[phase]) + int'(mask[phase+1]);
  end
  return n;
endfunction

function automatic int unsigned slot_n(int unsigned slot);
  return kept_bits(slots[slot].k, slots[slot].period, slots[slot].mask);
endfunction

function automatic int unsigned data_words(int unsigned slot);
  return (slots[slot].k - crc_bits(slots[slot].crc_len) + 63) / 64;
endfunction

function automatic int unsigned gcd(int unsigned a, int unsigned b);
  while (b != 0) begin
    int unsigned t = a % b;
    a = b;
    b = t;
  end
  return a;
endfunction

// Pick QPP coefficients that give a permutation: f1 coprime to N and f2 a multiple of every prime of N
function automatic void pick_qpp(int unsigned n, output int unsigned f1, output int unsigned f2);
  int unsigned radical = 1;
  int unsigned rest = n;
  for (int unsigned p = 2; p * p <= rest; p++) begin
    if (rest % p == 0) begin
      radical *= p;
      while (rest % p == 0) rest /= p;
    end
  end
  if (rest > 1) radical *= rest;
  f2 = (radical < n) ? radical : 0;
  if (n % 4 == 0 && f2 % 4 != 0 && 2 * f2 < n) f2 *= 2;
  f1 = 3;
  while (gcd(f1, n) != 1) f1 += 2;
endfunction

function automatic bit is_permutation(int unsigned n, int unsigned f1, int unsigned f2);
  bit seen[] = new[n];
  for (longint unsigned i = 0; i < n; i++) begin
    longint unsigned p = (longint'(f1) * i + longint'(f2) * i * i) % n;
    if (seen[p]) return 1'b0;
    seen[p] = 1'b1;
  end
  return 1'b1;
endfunction

// Register access
task automatic reg_write(logic [11:0] address, logic [31:0] data);
  fw.reg_write(address, data);
endtask

task automatic reg_read(logic [11:0] address, output logic [31:0] data);
  fw.reg_read(address, data);
endtask

task automatic reg_expect(logic [11:0] address, logic [31:0] expected, logic [31:0] mask, string what);
  fw.reg_expect(address, expected, mask, what);
endtask

task automatic reg_poll(logic [11:0] address, logic [31:0] mask, logic [31:0] value, longint unsigned limit,
                        string what);
  fw.reg_poll(address, mask, value, limit, what);
endtask

// Reset the design and the harness state
task automatic apply_reset(int unsigned length);
  rst_n <= 1'b0;
  wait_cycles(length);
  clear_scoreboard();
  rst_n <= 1'b1;
endtask

function automatic void clear_scoreboard();
  jobs.delete();
  sq_tail = 0;
  cq_head = 0;
  fetch_ptr = 0;
  done_ptr = 0;
  reap_ptr = 0;
  cq_written = 0;
  cpl_outstanding = 0;
  cpl_rewrite_due = 1'b0;
  cpl_failures = 0;
  rings_set = 1'b0;
  write_kind_q.delete();
  cpl_aw_cycles.delete();
  fetch_cycles.delete();
  cpl_done_cycles.delete();
  for (int i = 0; i < NUM_SLOTS; i++) slots[i].k = 0;
endfunction

// Edge tables from a case file, one row value a line
function automatic void read_table(string name, output logic [10:0] rows[$]);
  int fd;
  int unsigned value;
  string path = {"dv/tests/cases/", name};
  rows.delete();
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  while ($fscanf(fd, "%h", value) == 1) rows.push_back(value[10:0]);
  $fclose(fd);
endfunction

task automatic load_tables(logic [10:0] outer[$], int unsigned nu_outer, logic [10:0] inner[$], int unsigned nu_inner,
                           bit expect_outer_valid = 1'b1, bit expect_inner_valid = 1'b1);
  fw.load_tables(outer, nu_outer, inner, nu_inner, expect_outer_valid, expect_inner_valid);
endtask

task automatic load_default_tables();
  logic [10:0] outer[$];
  logic [10:0] inner[$];
  read_table("trellis_outer_7_5.hex", outer);
  read_table("trellis_inner_accumulator.hex", inner);
  load_tables(outer, 2, inner, 1);
endtask

// Slot algorithm of +algorithm= (hagenauer, battail or map), which tests and vector scripts take by default
function automatic string algorithm_name();
  string name = "hagenauer";
  void'($value$plusargs("algorithm=%s", name));
  return name;
endfunction

function automatic int unsigned default_algorithm();
  case (algorithm_name())
    "hagenauer": return 0;
    "battail": return 1;
    "map": return 2;
    default: fail($sformatf("unknown +algorithm=%s", algorithm_name()));
  endcase
  return 0;
endfunction

// Option of the vector scripts for the same algorithm
function automatic string algorithm_option();
  string name;
  if (!$value$plusargs("algorithm=%s", name)) return "";
  return {" --algorithm ", name};
endfunction

// Configuration slots
function automatic slot_t make_slot(int unsigned k, int unsigned period, logic [15:0] mask, int unsigned crc_len);
  slot_t cfg;
  int unsigned n;
  cfg.k = k;
  cfg.period = period;
  cfg.mask = mask;
  cfg.crc_len = crc_len;
  case (crc_len)
    1: cfg.crc_poly = 32'h0000_1021;
    2: cfg.crc_poly = 32'h0086_4CFB;
    3: cfg.crc_poly = 32'h04C1_1DB7;
    default: cfg.crc_poly = 32'h0;
  endcase
  cfg.scale = 12;
  cfg.algorithm = default_algorithm();
  n = kept_bits(k, period, mask);
  pick_qpp(n, cfg.f1, cfg.f2);
  return cfg;
endfunction

task automatic program_slot(int unsigned slot, slot_t cfg, bit expect_valid = 1'b1, bit expect_divides = 1'b1);
  fw.program_slot(slot, cfg, expect_valid, expect_divides);
endtask

// Rings
task automatic setup_rings(int unsigned sq_size_log2, int unsigned cq_size_log2);
  fw.setup_rings(sq_size_log2, cq_size_log2);
endtask

task automatic enable(bit jobs_on, bit rx_on);
  reg_write(REG_CTRL, (jobs_on ? CTRL_ENABLE : 32'h0) | (rx_on ? CTRL_RX_ENABLE : 32'h0));
endtask

// Receive path
task automatic setup_rx(int unsigned slot, bit en_a, bit en_b, int unsigned weight_a, int unsigned weight_b,
                        logic [63:0] marker, int unsigned acquire, int unsigned track, int unsigned misses);
  fw.setup_rx(slot, en_a, en_b, weight_a, weight_b, marker, acquire, track, misses);
endtask

// Jobs
function automatic job_t new_job(logic [7:0] opcode, int unsigned slot, int unsigned max_iter, logic [1:0] stop);
  job_t job;
  job.opcode = opcode;
  job.slot = slot;
  job.max_iter = max_iter;
  job.stop = stop;
  job.tag = 32'hC0DE_0000 | 32'(job_serial);
  job.out_addr = DATA_BASE + DATA_STRIDE * 64'(job_serial);
  job.in_addr = SOURCE_BASE + DATA_STRIDE * 64'(job_serial);
  job.status_mask = 8'hff;
  job.tag_zero = 1'b0;
  job.check_iters = 1'b0;
  job.check_corrected = 1'b0;
  job.check_sync = 1'b0;
  job.check_data = 1'b0;
  job.write_lo = 0;
  job.write_hi = 0;
  job.read_lo = 0;
  job.read_hi = 0;
  job.fetch_cycle = 0;
  job.done_cycle = 0;
  job_serial++;
  return job;
endfunction

function automatic void expect_status(ref job_t job, input status_e status);
  job.status_mask = status_bit(status);
  if (status != ST_OK && status != ST_CRC_FAIL) job.check_iters = 1'b0;
endfunction

function automatic void allow_status(ref job_t job, input status_e status);
  job.status_mask |= status_bit(status);
endfunction

// Address ranges a decode or encode job may use, from its slot
function automatic void job_ranges(ref job_t job);
  if (job.slot < NUM_SLOTS && slots[job.slot].k != 0) begin
    logic [63:0] bytes = 64'(8 * data_words(job.slot));
    if (job.opcode == OP_DECODE) begin
      job.write_lo = job.out_addr;
      job.write_hi = job.out_addr + bytes;
    end
    if (job.opcode == OP_ENCODE) begin
      job.read_lo = job.in_addr;
      job.read_hi = job.in_addr + bytes;
    end
  end
endfunction

function automatic logic [63:0] descriptor_word0(job_t job);
  return {job.tag, 6'b0, job.stop, 3'b0, 5'(job.max_iter), 6'b0, 2'(job.slot), job.opcode};
endfunction

// Reserved descriptor bits, written as 0 unless a test sets reserved_fill_on
localparam logic [63:0] DESC_WORD0_RESERVED = 64'h0000_0000_FCE0_FC00;
bit reserved_fill_on;
int unsigned reserved_fill_count;

// Set every reserved bit in odd-numbered posts and random ones in the others
function automatic logic [63:0] reserved_fill();
  if (!reserved_fill_on) return 64'h0;
  reserved_fill_count++;
  return (reserved_fill_count % 2 == 1) ? '1 : {$urandom, $urandom};
endfunction

// Write the descriptor at the tail without moving SQ_TAIL
task automatic post(job_t job, bit ring = 1'b1);
  fw.post(job, ring);
endtask

task automatic ring_tail();
  reg_write(REG_SQ_TAIL, 32'(sq_tail));
endtask

function automatic completion_rec_t read_completion(int unsigned entry);
  completion_rec_t rec;
  logic [63:0] word0 = mem.peek(CQ_BASE + 64'(16 * entry));
  logic [63:0] word1 = mem.peek(CQ_BASE + 64'(16 * entry) + 8);
  rec.tag = word0[31:0];
  rec.status = word0[39:32];
  rec.iters = int'(word0[44:40]);
  rec.sq_index = int'(word0[63:48]);
  rec.corrected = int'(word1[31:0]);
  rec.sync_offset = int'($signed(word1[47:32]));
  rec.sync_valid = word1[48];
  rec.inverted = word1[49];
  rec.flywheel = word1[50];
  return rec;
endfunction

// Compare one completion with its job
function automatic void check_completion(int unsigned serial, completion_rec_t rec);
  string who = $sformatf("job %0d", jobs[serial].index);
  jobs[serial].status = rec.status;
  jobs[serial].iters_used = rec.iters;
  jobs[serial].corrected_bits = rec.corrected;
  if (rec.sq_index != jobs[serial].index) fail($sformatf("%s: completion carries sq_index %0d", who, rec.sq_index));
  if (rec.tag != (jobs[serial].tag_zero ? 32'h0 : jobs[serial].tag))
    fail($sformatf(
         "%s: completion tag 0x%08h, expected 0x%08h", who, rec.tag, jobs[serial].tag_zero ? 32'h0 : jobs[serial].tag));
  if (rec.status > ST_DESC_ERR || !jobs[serial].status_mask[rec.status[2:0]])
    fail($sformatf("%s: status %s, expected mask 0x%02h", who, status_name(rec.status), jobs[serial].status_mask));
  if (jobs[serial].check_iters && rec.iters != jobs[serial].iters)
    fail($sformatf("%s: iters_used %0d, expected %0d", who, rec.iters, jobs[serial].iters));
  if (jobs[serial].check_corrected && rec.corrected != jobs[serial].corrected)
    fail($sformatf("%s: corrected_bits %0d, expected %0d", who, rec.corrected, jobs[serial].corrected));
  if (jobs[serial].check_sync && (rec.sync_offset != jobs[serial].sync_offset || rec.sync_valid != jobs[serial].sync_valid ||
                         rec.inverted != jobs[serial].inverted || rec.flywheel != jobs[serial].flywheel))
    fail($sformatf(
         "%s: sync offset %0d valid %0d inverted %0d flywheel %0d, expected %0d %0d %0d %0d",
         who,
         rec.sync_offset,
         rec.sync_valid,
         rec.inverted,
         rec.flywheel,
         jobs[serial].sync_offset,
         jobs[serial].sync_valid,
         jobs[serial].inverted,
         jobs[serial].flywheel
         ));
  if ((rec.status == ST_DESC_ERR || rec.status == ST_SYNC_LOST) && rec.iters != 0)
    fail($sformatf("%s: %s with iters_used %0d", who, status_name(rec.status), rec.iters));
  if (jobs[serial].opcode != OP_DECODE && (rec.sync_valid || rec.corrected != 0 || rec.sync_offset != 0))
    fail($sformatf("%s: sync or corrected fields set on a non-decode job", who));
  if (jobs[serial].check_data && (rec.status == ST_OK || rec.status == ST_CRC_FAIL)) check_data(serial);
  note($sformatf(
       "%s: %s, iters %0d, corrected %0d, sync %0d/%0d/%0d/%0d",
       who,
       status_name(
           rec.status
       ),
       rec.iters,
       rec.corrected,
       rec.sync_valid,
       rec.sync_offset,
       rec.inverted,
       rec.flywheel
       ));
endfunction

// Decoded data against the model, bit for bit
function automatic void check_data(int unsigned serial);
  int unsigned wrong = 0;
  int unsigned first = 0;
  foreach (jobs[serial].data[i]) begin
    logic [63:0] seen = mem.peek(jobs[serial].out_addr + 64'(8 * i));
    if (seen !== jobs[serial].data[i]) begin
      if (wrong == 0) first = i;
      wrong += $countones(seen ^ jobs[serial].data[i]);
    end
  end
  if (wrong != 0)
    fail($sformatf(
         "job %0d: %0d decoded bits differ from the model, first in word %0d", jobs[serial].index, wrong, first));
endfunction

// Reap completions until count more have arrived
task automatic reap(int unsigned count, longint unsigned limit = 3_000_000);
  fw.reap(count, limit);
endtask

// Wait for the completion write of a job to receive OKAY, without reaping
task automatic wait_done(int unsigned serial, longint unsigned limit = 3_000_000);
  fw.wait_done(serial, limit);
endtask

task automatic wait_fetch(int unsigned serial, longint unsigned limit = 3_000_000);
  fw.wait_fetch(serial, limit);
endtask

task automatic abort_job(int unsigned index, bit valid = 1'b1);
  reg_write(REG_ABORT, (valid ? ABORT_VALID : 32'h0) | 32'(index));
endtask

// Error log
typedef struct {
  logic [3:0]  source;
  logic [7:0]  code;
  int unsigned sq_index;
  logic [31:0] tag;
  logic [63:0] addr;
} error_entry_t;

task automatic pop_error(output error_entry_t entry, output int unsigned level);
  fw.pop_error(entry, level);
endtask

task automatic expect_error(logic [3:0] source, logic [7:0] code, int unsigned sq_index, logic [63:0] addr,
                            bit check_addr = 1'b1);
  fw.expect_error(source, code, sq_index, addr, check_addr);
endtask

task automatic read_stats(output int unsigned stats[STAT_COUNT]);
  fw.read_stats(stats);
endtask

// Symbols of generated frames: the marker at full scale, then a small random payload
function automatic void push_marker(bit to_a, bit to_b, logic [63:0] marker, bit inverted);
  for (int i = MARKER_LEN - 1; i >= 0; i--) begin
    logic signed [5:0] symbol = (marker[i] ^ inverted) ? -6'sd31 : 6'sd31;
    if (to_a) src_a.push(symbol, 1'b0);
    if (to_b) src_b.push(symbol, 1'b0);
  end
endfunction

function automatic void push_random_frame(int unsigned n, bit erased = 1'b0, int amplitude = 7);
  push_marker(1'b1, 1'b1, TB_MARKER, 1'b0);
  for (int unsigned i = 0; i < n; i++) begin
    logic signed [5:0] symbol = erased ? 6'sd0 : 6'($signed($urandom_range(2 * amplitude)) - amplitude);
    src_a.push(symbol, erased);
    src_b.push(symbol, erased);
  end
endfunction

// Receive path for generated frames on slot 0, high thresholds against the random payload
task automatic setup_rx_generated(int unsigned slot);
  setup_rx(slot, 1'b1, 1'b1, 8, 8, TB_MARKER, 1200, 1000, 3);
endtask

// Monitors: descriptor fetch order, write ranges, completion ring
function automatic bit in_sq(logic [63:0] address);
  return rings_set && address >= SQ_BASE && address < SQ_BASE + 64'(32 << sq_log2);
endfunction

function automatic bit in_cq(logic [63:0] address);
  return rings_set && address >= CQ_BASE && address < CQ_BASE + 64'(16 << cq_log2);
endfunction

function automatic int unsigned cq_used();
  int unsigned size = 1 << cq_log2;
  return (cq_written + size - cq_head) % size;
endfunction

always @(posedge clk) begin
  if (rst_n && m_axi_arvalid && m_axi_arready) begin
    automatic logic [63:0] last_byte = m_axi_araddr + 64'(8 * (int'(m_axi_arlen) + 1));
    if (in_sq(m_axi_araddr)) begin
      automatic int unsigned entry = int'((m_axi_araddr - SQ_BASE) >> 5);
      if (cpl_outstanding != 0 || cpl_rewrite_due)
        fail($sformatf("descriptor %0d fetched before the previous completion write received OKAY", entry));
      if (cq_used() >= (1 << cq_log2) - 1)
        fail($sformatf("descriptor %0d fetched while the completion ring is full", entry));
      if (fetch_ptr >= jobs.size()) begin
        fail($sformatf("descriptor %0d fetched but no job is posted there", entry));
      end else begin
        if (entry != jobs[fetch_ptr].index)
          fail($sformatf("descriptor %0d fetched, expected %0d", entry, jobs[fetch_ptr].index));
        jobs[fetch_ptr].fetch_cycle = cycle;
        fetch_ptr++;
      end
      fetch_cycles.push_back(cycle);
      ->fetch_seen;
    end else if (fetch_ptr == 0 || m_axi_araddr < jobs[fetch_ptr-1].read_lo ||
                 last_byte > jobs[fetch_ptr-1].read_hi) begin
      fail($sformatf("read of 0x%016h, %0d beats, outside the job in flight", m_axi_araddr, int'(m_axi_arlen) + 1));
    end
  end

  if (rst_n && m_axi_awvalid && m_axi_awready) begin
    automatic logic [63:0] last_byte = m_axi_awaddr + 64'(8 * (int'(m_axi_awlen) + 1));
    if (in_cq(m_axi_awaddr)) begin
      automatic int unsigned entry = int'((m_axi_awaddr - CQ_BASE) >> 4);
      automatic int unsigned expected_entry = cq_written % (1 << cq_log2);
      if (m_axi_awlen != 8'd1) fail($sformatf("completion write of %0d beats", int'(m_axi_awlen) + 1));
      if (entry != expected_entry)
        fail($sformatf("completion written to entry %0d, expected %0d", entry, expected_entry));
      if (!cpl_rewrite_due && cq_used() >= (1 << cq_log2) - 1)
        fail($sformatf("completion written to entry %0d over an entry not yet reaped", entry));
      if (cpl_rewrite_due && entry != cpl_failed_index)
        fail($sformatf("entry %0d written before the failed entry %0d", entry, cpl_failed_index));
      cpl_rewrite_due = 1'b0;
      cpl_outstanding++;
      write_kind_q.push_back(KIND_CPL);
      cpl_aw_cycles.push_back(cycle);
      ->cpl_aw_seen;
    end else begin
      if (fetch_ptr == 0 || m_axi_awaddr < jobs[fetch_ptr-1].write_lo || last_byte > jobs[fetch_ptr-1].write_hi)
        fail($sformatf("write of 0x%016h, %0d beats, outside the job in flight", m_axi_awaddr, int'(m_axi_awlen) + 1));
      write_kind_q.push_back(KIND_DATA);
    end
  end

  if (rst_n && m_axi_bvalid && m_axi_bready) begin
    if (write_kind_q.size() == 0) begin
      fail("write response with no write outstanding");
    end else if (write_kind_q.pop_front() == KIND_CPL) begin
      cpl_outstanding--;
      if (m_axi_bresp == AXI_RESP_OKAY) begin
        cq_written++;
        if (done_ptr < jobs.size()) begin
          jobs[done_ptr].done_cycle = cycle;
          done_ptr++;
        end
        cpl_done_cycles.push_back(cycle);
        ->cpl_done_seen;
      end else begin
        cpl_rewrite_due  = 1'b1;
        cpl_failed_index = cq_written % (1 << cq_log2);
        cpl_failures++;
      end
    end
  end
end

// Ports stay idle from the second cycle of reset on
logic reset_held = 1'b0;

always @(posedge clk) begin
  reset_held <= !rst_n;
  if (!rst_n && reset_held &&
      (s_a_tready || s_b_tready || apb_pready || m_mod_tvalid || m_axi_arvalid || m_axi_awvalid ||
       m_axi_wvalid || irq) !== 1'b0)
    fail($sformatf(
         "port active during reset: tready %b%b pready %b tvalid %b arvalid %b awvalid %b wvalid %b irq %b",
         s_a_tready,
         s_b_tready,
         apb_pready,
         m_mod_tvalid,
         m_axi_arvalid,
         m_axi_awvalid,
         m_axi_wvalid,
         irq
         ));
end

// Final checks and verdict
task automatic finish_test();
  int unsigned total;
  logic [31:0] value;
  if (rst_n && rings_set) begin
    wait_cycles(600);
    if (reap_ptr != jobs.size()) fail($sformatf("%0d jobs posted, %0d completions reaped", jobs.size(), reap_ptr));
    if (cq_written != reap_ptr) fail($sformatf("%0d completions written, %0d reaped", cq_written, reap_ptr));
    reg_read(REG_CQ_TAIL, value);
    if (value[15:0] != cq_head) fail($sformatf("CQ_TAIL %0d, expected %0d", value[15:0], cq_head));
  end
  total = errors + apb.errors + mem.errors + src_a.errors + src_b.errors + sink.errors;
`ifndef RSC_GATE_LEVEL
  total += dut.u_decoder.u_ext_mon.finish();
`else
  $display("extrinsic monitor: not built into the gate-level testbench");
`endif
  $display("axi: %0d reads, %0d writes, at most %0d reads and %0d writes outstanding", mem.reads_accepted,
           mem.writes_accepted, mem.max_read_outstanding, mem.max_write_outstanding);
  if (total == 0) begin
    $display("PASS %s S=%0d seed=%0d cycles=%0d", test_name, S, seed, cycle);
    $finish;
  end else begin
    $display("FAIL %s S=%0d seed=%0d: %0d errors", test_name, S, seed, total);
    $fatal(1, "test failed");
  end
endtask

// Firmware calls that the tests make many times, as class methods, because Verilator inlines a module task at
// every call and would otherwise build each test into one very large C++ function
class firmware;
  task reg_write(logic [11:0] address, logic [31:0] data);
    bit slverr;
    apb.write(address, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on write of 0x%08h to 0x%03h", data, address));
  endtask

  task reg_read(logic [11:0] address, output logic [31:0] data);
    bit slverr;
    apb.read(address, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on read of 0x%03h", address));
  endtask

  task reg_expect(logic [11:0] address, logic [31:0] expected, logic [31:0] mask, string what);
    logic [31:0] data;
    reg_read(address, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, address, data, expected, mask));
  endtask

  task reg_poll(logic [11:0] address, logic [31:0] mask, logic [31:0] value, longint unsigned limit,
                string what);
    logic [31:0] data;
    longint unsigned start = cycle;
    forever begin
      reg_read(address, data);
      if ((data & mask) == value) break;
      if (cycle - start > limit) begin
        fail($sformatf("%s: register 0x%03h still 0x%08h after %0d cycles", what, address, data, limit));
        break;
      end
      wait_cycles(8);
    end
  endtask

  task load_tables(logic [10:0] outer[$], int unsigned nu_outer, logic [10:0] inner[$], int unsigned nu_inner,
                   bit expect_outer_valid = 1'b1, bit expect_inner_valid = 1'b1);
    logic [31:0] status;
    foreach (outer[e]) reg_write(REG_TRELLIS_OUTER + 12'(4 * e), 32'(outer[e]));
    foreach (inner[e]) reg_write(REG_TRELLIS_INNER + 12'(4 * e), 32'(inner[e]));
    reg_write(REG_TABLE_CFG, 32'(nu_outer) | (32'(nu_inner) << 4));
    reg_write(REG_TABLE_COMMIT, 32'h3);
    reg_poll(REG_TABLE_STATUS, 32'h30, 32'h0, 100_000, "table commit");
    reg_read(REG_TABLE_STATUS, status);
    if (status[TABLE_ST_OUTER_VALID] != expect_outer_valid || status[TABLE_ST_INNER_VALID] != expect_inner_valid)
      fail($sformatf(
           "TABLE_STATUS 0x%08h, expected outer valid %0d and inner valid %0d",
           status,
           expect_outer_valid,
           expect_inner_valid
           ));
  endtask

  task program_slot(int unsigned slot, slot_t cfg, bit expect_valid = 1'b1, bit expect_divides = 1'b1);
    logic [11:0] base = REG_SLOT_BASE + REG_SLOT_STRIDE * 12'(slot);
    logic [31:0] status;
    int unsigned n = kept_bits(cfg.k, cfg.period, cfg.mask);
    reg_write(base + SLOT_K, 32'(cfg.k));
    reg_write(base + SLOT_PUNCT, 32'(cfg.period) | (32'(cfg.mask) << 16));
    reg_write(base + SLOT_QPP_F1, 32'(cfg.f1));
    reg_write(base + SLOT_QPP_F2, 32'(cfg.f2));
    reg_write(base + SLOT_CRC, 32'(cfg.crc_len));
    reg_write(base + SLOT_POLY, cfg.crc_poly);
    reg_write(base + SLOT_OPTIONS, 32'(cfg.scale) | (32'(cfg.algorithm) << 8));
    reg_write(base + SLOT_COMMIT, 32'h1);
    reg_poll(base + SLOT_STATUS, 32'h8, 32'h0, 25_000, $sformatf("slot %0d commit", slot));
    reg_read(base + SLOT_STATUS, status);
    if (!status[SLOT_ST_COMMITTED] || status[SLOT_ST_VALID] != expect_valid)
      fail($sformatf("slot %0d status 0x%08h, expected committed and valid %0d", slot, status, expect_valid));
    if (expect_valid && (status[SLOT_ST_S_DIVIDES_N] != expect_divides || int'(status[30:16]) != n))
      fail($sformatf("slot %0d status 0x%08h, expected N %0d and S divides N %0d", slot, status, n, expect_divides));
    slots[slot] = cfg;
    note($sformatf(
         "slot %0d committed: K %0d, P %0d, mask 0x%0h, N %0d, f1 %0d, f2 %0d, generation %0d",
         slot,
         cfg.k,
         cfg.period,
         cfg.mask,
         n,
         cfg.f1,
         cfg.f2,
         status[15:8]
         ));
  endtask

  task setup_rings(int unsigned sq_size_log2, int unsigned cq_size_log2);
    sq_log2 = sq_size_log2;
    cq_log2 = cq_size_log2;
    reg_write(REG_SQ_BASE_LO, SQ_BASE[31:0]);
    reg_write(REG_SQ_BASE_HI, SQ_BASE[63:32]);
    reg_write(REG_SQ_SIZE, 32'(sq_size_log2));
    reg_write(REG_CQ_BASE_LO, CQ_BASE[31:0]);
    reg_write(REG_CQ_BASE_HI, CQ_BASE[63:32]);
    reg_write(REG_CQ_SIZE, 32'(cq_size_log2));
    mem.fill(CQ_BASE, (1 << cq_size_log2) * 2, POISON);
    rings_set = 1'b1;
  endtask

  task setup_rx(int unsigned slot, bit en_a, bit en_b, int unsigned weight_a, int unsigned weight_b,
                logic [63:0] marker, int unsigned acquire, int unsigned track, int unsigned misses);
    reg_write(REG_RX_CHAN, 32'(en_a) | (32'(en_b) << 1) | (32'(weight_a) << 8) | (32'(weight_b) << 12));
    reg_write(REG_RX_SLOT, 32'(slot));
    reg_write(REG_MARKER_LO, marker[31:0]);
    reg_write(REG_MARKER_HI, marker[63:32]);
    reg_write(REG_SYNC_THRESH, 32'(acquire) | (32'(track) << 16));
    reg_write(REG_FLYWHEEL, 32'(misses));
  endtask

  task post(job_t job, bit ring = 1'b1);
    logic [63:0] entry = SQ_BASE + 64'(32 * sq_tail);
    logic [63:0] reserved = reserved_fill();
    job.index = sq_tail;
    if ((job.status_mask & ~(status_bit(ST_DESC_ERR) | status_bit(ST_SYNC_LOST))) != 0) job_ranges(job);
    mem.poke(entry, descriptor_word0(job) | (reserved & DESC_WORD0_RESERVED));
    mem.poke(entry + 8, job.out_addr);
    mem.poke(entry + 16, job.in_addr);
    mem.poke(entry + 24, reserved);
    if (job.opcode == OP_DECODE && job.write_hi > job.write_lo) begin
      mem.fill(job.write_lo, int'((job.write_hi - job.write_lo) >> 3) + 1, POISON);
    end
    jobs.push_back(job);
    sq_tail = (sq_tail + 1) % (1 << sq_log2);
    if (ring) reg_write(REG_SQ_TAIL, 32'(sq_tail));
    note($sformatf(
         "posted job %0d (%s, slot %0d, max_iter %0d, stop %0d, tag 0x%08h)",
         job.index,
         job.opcode == OP_DECODE ? "DECODE" : job.opcode == OP_ENCODE ? "ENCODE" : "other",
         job.slot,
         job.max_iter,
         job.stop,
         job.tag
         ));
  endtask

  task reap(int unsigned count, longint unsigned limit = 3_000_000);
    logic [31:0] tail;
    longint unsigned start = cycle;
    int unsigned got = 0;
    int unsigned size = 1 << cq_log2;
    while (got < count) begin
      reg_read(REG_CQ_TAIL, tail);
      if (tail[15:0] >= size) fail($sformatf("CQ_TAIL %0d outside a ring of %0d", tail, size));
      while (cq_head != tail[15:0] && got < count) begin
        completion_rec_t rec = read_completion(cq_head);
        if (reap_ptr >= jobs.size()) begin
          fail($sformatf(
               "completion at entry %0d with no job posted (sq_index %0d, status %s)",
               cq_head,
               rec.sq_index,
               status_name(
                   rec.status
               )
               ));
        end else begin
          check_completion(reap_ptr, rec);
          reap_ptr++;
        end
        mem.fill(CQ_BASE + 64'(16 * cq_head), 2, POISON);
        cq_head = (cq_head + 1) % size;
        got++;
        reg_write(REG_CQ_HEAD, 32'(cq_head));
      end
      if (got < count) begin
        if (cycle - start > limit) begin
          fail($sformatf("only %0d of %0d completions after %0d cycles", got, count, limit));
          break;
        end
        wait_cycles(32);
      end
    end
  endtask

  task wait_done(int unsigned serial, longint unsigned limit = 3_000_000);
    longint unsigned start = cycle;
    while (done_ptr <= serial) begin
      if (cycle - start > limit) begin
        fail($sformatf("job %0d not completed after %0d cycles", serial, limit));
        break;
      end
      @(posedge clk);
    end
  endtask

  task wait_fetch(int unsigned serial, longint unsigned limit = 3_000_000);
    longint unsigned start = cycle;
    while (fetch_ptr <= serial) begin
      if (cycle - start > limit) begin
        fail($sformatf("job %0d not fetched after %0d cycles", serial, limit));
        break;
      end
      @(posedge clk);
    end
  endtask

  task pop_error(output error_entry_t entry, output int unsigned level);
    logic [31:0] info;
    logic [31:0] value;
    reg_read(REG_ERR_COUNT, value);
    level = int'(value[2:0]);
    reg_read(REG_ERR_INFO, info);
    entry.source = info[3:0];
    entry.code = info[15:8];
    entry.sq_index = int'(info[31:16]);
    reg_read(REG_ERR_TAG, entry.tag);
    reg_read(REG_ERR_ADDR_LO, value);
    entry.addr[31:0] = value;
    reg_read(REG_ERR_ADDR_HI, value);
    entry.addr[63:32] = value;
    if (level != 0) reg_write(REG_ERR_POP, 32'h1);
  endtask

  task expect_error(logic [3:0] source, logic [7:0] code, int unsigned sq_index, logic [63:0] addr,
                    bit check_addr = 1'b1);
    error_entry_t entry;
    int unsigned  level;
    pop_error(entry, level);
    if (level == 0) begin
      fail($sformatf("error log empty, expected source %0d code 0x%02h for job %0d", source, code, sq_index));
    end else if (entry.source != source || entry.code != code || entry.sq_index != sq_index ||
                 (check_addr && entry.addr != addr)) begin
      fail($sformatf(
           "error log source %0d code 0x%02h job %0d addr 0x%016h, expected %0d 0x%02h %0d 0x%016h",
           entry.source,
           entry.code,
           entry.sq_index,
           entry.addr,
           source,
           code,
           sq_index,
           addr
           ));
    end else begin
      note($sformatf("error log: source %0d code 0x%02h job %0d addr 0x%016h", entry.source, entry.code,
                     entry.sq_index, entry.addr));
    end
  endtask

  task read_stats(output int unsigned stats[STAT_COUNT]);
    for (int i = 0; i < STAT_COUNT; i++) begin
      logic [31:0] value;
      if (i == STAT_UNMAPPED) begin
        stats[i] = 0;
        continue;
      end
      reg_read(REG_STAT_BASE + 12'(4 * i), value);
      stats[i] = value;
    end
  endtask
endclass

firmware fw = new;
