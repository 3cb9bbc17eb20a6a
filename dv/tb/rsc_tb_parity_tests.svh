// Parity errors in every memory of the error log

localparam int unsigned PARITY_K = 1024;
localparam int unsigned FAULT_MAX_ITER = 4;
localparam int unsigned CLEAN_MAX_ITER = 2;
localparam int unsigned CLEAN_FRAMES = 2;
localparam longint unsigned POINT_WAIT_LIMIT = 400_000;

// Stored bit positions: data bits first, then one parity bit per lane
localparam int unsigned FRAME_PARITY_BIT = LLR_W;
localparam int unsigned EXT_PARITY_BIT = 2 * LLR_W;
localparam int unsigned DEC_PARITY_BIT = DEC_WORD_W;
localparam int unsigned ILV_BITS = 8;
localparam int unsigned ILV_PARITY_BIT = ILV_BITS;

// Frame-buffer offsets that the inner half reads only after its warm-up and before its look-ahead
localparam int unsigned FRAME_EARLY_OFFSET = 40;
localparam int unsigned FRAME_LATE_OFFSET = 60;

// Extrinsic values chosen about this many steps into the half that reads them
localparam int unsigned EXT_READ_STEP = 48;
localparam int unsigned EXT_READ_GAP = 16;

// E_i2o offsets that the owning lane reads early and late in an outer half at rate 1/2
localparam int unsigned I2O_EARLY_OFFSET = 4;
localparam int unsigned I2O_LATE_OFFSET = 150;

// Encoder flips go in after this many code bits, into words first read at least this many steps later
localparam int unsigned ENC_FLIP_BEATS = 16;
localparam int unsigned ENC_READ_MARGIN = 48;
localparam int unsigned ENC_READ_GAP = 16;

typedef enum int {
  POINT_INNER,
  POINT_OUTER,
  POINT_PASS
} decode_point_e;

int unsigned ilv_inverse[];
int unsigned frames_used;
int unsigned parity_jobs;

function automatic string memory_name(mem_id_e memory);
  case (memory)
    MEM_FRAME: return "frame buffer";
    MEM_EXT_O2I: return "E_o2i";
    MEM_EXT_I2O: return "E_i2o";
    MEM_DECISION: return "decision memory";
    MEM_ENC_ILV: return "encoder interleaver";
    default: return $sformatf("memory %0d", memory);
  endcase
endfunction

function automatic string bit_kind(bit parity_bit);
  if (parity_bit) return "parity";
  return "data";
endfunction

function automatic string point_name(decode_point_e point, int unsigned iteration);
  case (point)
    POINT_INNER: return $sformatf("at the start of the inner half of iteration %0d", iteration);
    POINT_OUTER: return $sformatf("at the start of the outer half of iteration %0d", iteration);
    default: return $sformatf("when the outer half of iteration %0d ends", iteration);
  endcase
endfunction

// Outer halves completed when the read in this half fails, as for an abort
function automatic int unsigned stopped_iterations(decode_point_e point, int unsigned iteration);
  return (point == POINT_PASS) ? iteration : iteration - 1;
endfunction

function automatic stored_bit_t stored_bit(mem_id_e memory, int unsigned buffer, int unsigned bank, int unsigned word,
                                           int unsigned position);
  stored_bit_t target;
  target.memory = memory;
  target.buffer = buffer;
  target.bank = bank;
  target.word = word;
  target.position = position;
  return target;
endfunction

function automatic logic [63:0] target_address(stored_bit_t target);
  return parity_address(target.buffer, target.bank, target.word);
endfunction

// Interleaver of slot 0 inverted, so position i reads index pi(i)
function automatic void invert_interleaver();
  int unsigned n = slot_n(0);
  longint unsigned f1 = slots[0].f1;
  longint unsigned f2 = slots[0].f2;
  ilv_inverse = new[n];
  for (longint unsigned i = 0; i < n; i++) ilv_inverse[(f1*i+f2*i*i)%n] = int'(i);
endfunction

// Inner-half step of the first read of position i, the next lane's warm-up reading the end of a segment
function automatic int unsigned inner_first_step(int unsigned i);
  int unsigned w = slot_n(0) / S;
  int unsigned lane = i / w;
  int unsigned offset = i % w;
  if (offset + INNER_WARMUP >= w && lane + 1 < S) return offset + INNER_WARMUP - w;
  return offset + INNER_WARMUP;
endfunction

function automatic int unsigned o2i_first_step(int unsigned n);
  return inner_first_step(ilv_inverse[n]);
endfunction

// Stored bit of the extrinsic value at punctured index n
function automatic stored_bit_t ext_bit(mem_id_e memory, int unsigned n, bit parity_bit);
  int unsigned w = slot_n(0) / S;
  int unsigned offset = n % w;
  int unsigned lane = offset % 2;
  int unsigned position = parity_bit ? EXT_PARITY_BIT + lane : lane * LLR_W + $urandom_range(LLR_W - 1);
  return stored_bit(memory, 0, n / w, offset / 2, position);
endfunction

// First read of either lane of the E_o2i word that holds index n
function automatic int unsigned o2i_word_first_step(int unsigned n);
  int unsigned w = slot_n(0) / S;
  int unsigned first = o2i_first_step(n);
  int unsigned partner = (n % w) ^ 1;
  if (partner < w && o2i_first_step(n - n % w + partner) < first) return o2i_first_step(n - n % w + partner);
  return first;
endfunction

// E_o2i index whose first read comes at or after the given step, the earliest such. The other lane of its word must
// not be read earlier, because that read does not check this lane.
function automatic int unsigned pick_o2i_value(int unsigned step);
  int unsigned n = slot_n(0);
  int unsigned best = 0;
  int unsigned best_step = '1;
  for (int unsigned index = 0; index < n; index++) begin
    int unsigned first = o2i_first_step(index);
    if (o2i_word_first_step(index) < first) continue;
    if (first >= step && first < best_step) begin
      best = index;
      best_step = first;
    end
  end
  return best;
endfunction

// First step s of lane t's own decisions, the first whose first kept index is at least tW
function automatic int unsigned own_step(int unsigned lane);
  int unsigned w = slot_n(0) / S;
  int unsigned kept = 0;
  for (int unsigned step = 0; step < slots[0].k + TAIL_STEPS; step++) begin
    int unsigned phase = 2 * (step % slots[0].period);
    if (slots[0].mask[phase] || slots[0].mask[phase+1]) begin
      if (kept >= lane * w) return step;
    end
    kept += int'(slots[0].mask[phase]) + int'(slots[0].mask[phase+1]);
  end
  return slots[0].k + TAIL_STEPS;
endfunction

function automatic int unsigned decision_words(int unsigned bank);
  int unsigned last = (bank + 1 < S) ? own_step(bank + 1) : slots[0].k;
  if (last > slots[0].k) last = slots[0].k;
  return (last - own_step(bank)) / DEC_WORD_W;
endfunction

// Inner step of the first read of an encoder interleaver word, past the last full word when none
function automatic int unsigned ilv_first_step(int unsigned word);
  int unsigned first = '1;
  for (int unsigned b = 0; b < ILV_BITS; b++) begin
    int unsigned index = word * ILV_BITS + b;
    if (index < slot_n(0) && ilv_inverse[index] < first) first = ilv_inverse[index];
  end
  return first;
endfunction

// Wait until the decoder reaches a half boundary of the job in flight, as the extrinsic monitor sees it
task automatic wait_decode_point(decode_point_e point, int unsigned iteration, string what);
  longint unsigned start = cycle;
`ifdef RSC_GATE_LEVEL
  fail($sformatf("%s: the half is read from the extrinsic monitor, which the netlist does not have", what));
`else
  forever begin
    bit reached;
    @(posedge clk);
    case (point)
      POINT_INNER:
      reached = dut.u_decoder.u_ext_mon.in_inner && dut.u_decoder.u_ext_mon.inner_halves == iteration - 1 &&
          dut.u_decoder.u_ext_mon.outer_halves == iteration - 1;
      POINT_OUTER:
      reached = dut.u_decoder.u_ext_mon.in_outer && dut.u_decoder.u_ext_mon.inner_halves == iteration &&
          dut.u_decoder.u_ext_mon.outer_halves == iteration - 1;
      default:
      reached = !dut.u_decoder.u_ext_mon.in_outer && dut.u_decoder.u_ext_mon.outer_halves == iteration;
    endcase
    if (dut.u_decoder.u_ext_mon.busy && reached) break;
    if (cycle - start > POINT_WAIT_LIMIT) begin
      fail($sformatf("%s: the decoder never got %s", what, point_name(point, iteration)));
      break;
    end
  end
`endif
endtask

// Monitor folder of the decode job that started last
function automatic string last_trace_folder();
`ifdef RSC_GATE_LEVEL
  return "";
`else
  return $sformatf("%s/monitor/job%0d", out_dir, dut.u_decoder.u_ext_mon.serial);
`endif
endfunction

// Expected output words of a finished decode from the model's final decisions
function automatic void model_words(string folder, int unsigned iterations, int unsigned k, output logic [63:0] words[$]);
  int fd;
  int value;
  int unsigned index = 0;
  words.delete();
  fd = $fopen($sformatf("%s/dec_%0d.txt", folder, iterations), "r");
  if (fd == 0) begin
    fail($sformatf("cannot open the model's decisions in %s", folder));
    return;
  end
  for (int unsigned i = 0; i < (k + 63) / 64; i++) words.push_back(64'h0);
  while ($fscanf(fd, "%d", value) == 1 && index < k) begin
    words[index/64][index%64] = value[0];
    index++;
  end
  $fclose(fd);
  if (index != k) fail($sformatf("%s/dec_%0d.txt has %0d decisions, K is %0d", folder, iterations, index, k));
endfunction

function automatic job_t clean_decode_job();
  job_t job = new_job(OP_DECODE, 0, CLEAN_MAX_ITER, 2'b00);
  expect_status(job, ST_OK);
  job.check_iters = 1'b1;
  job.iters = CLEAN_MAX_ITER;
  return job;
endfunction

// One error log entry for the stopped job, naming the memory and the first failing word
task automatic check_parity_entry(string what, int unsigned serial, mem_id_e memory, logic [63:0] address);
  error_entry_t entry;
  int unsigned level;
  logic [31:0] value;

  pop_error(entry, level);
  if (level != 1) fail($sformatf("%s: %0d error log entries, expected 1", what, level));
  if (entry.source != ERR_SRC_PARITY || entry.code != 8'(memory) || entry.sq_index != jobs[serial].index ||
      entry.tag != jobs[serial].tag)
    fail($sformatf(
         "%s: error log source %0d code %0d job %0d tag 0x%08h, expected %0d %0d %0d 0x%08h",
         what,
         entry.source,
         entry.code,
         entry.sq_index,
         entry.tag,
         ERR_SRC_PARITY,
         memory,
         jobs[serial].index,
         jobs[serial].tag
         ));
  if (entry.addr != address)
    fail($sformatf(
         "%s: error log address 0x%06h (buffer %0d bank %0d word %0d), expected 0x%06h",
         what,
         entry.addr,
         entry.addr[PAR_WORD_W+PAR_BANK_W],
         entry.addr[PAR_WORD_W+:PAR_BANK_W],
         entry.addr[PAR_WORD_W-1:0],
         address
         ));
  else note($sformatf("%s: error log names %s at 0x%06h", what, memory_name(memory), entry.addr));
  reg_expect(REG_ERR_COUNT, 0, 32'h7, $sformatf("%s: error log after the pop", what));

  // Count the job once and raise the error and parity interrupts
  parity_jobs++;
  reg_expect(REG_STAT_BASE + 12'h0C, parity_jobs, '1, $sformatf("%s: STAT_PARITY", what));
  reg_read(REG_IRQ_STATUS, value);
  if ((value & 32'h13) != 32'h13) fail($sformatf("%s: IRQ_STATUS 0x%02h, expected CPL, ERR and PARITY", what, value));
  reg_write(REG_IRQ_STATUS, 32'h1f);
endtask

// DECODE job with the given stored bits flipped at a half boundary, then a clean decode checked against the model
task automatic decode_fault(string what, decode_point_e point, int unsigned iteration, stored_bit_t targets[$],
                            logic [63:0] address);
  mem_id_e memory = targets[0].memory;
  job_t job;
  int unsigned serial = jobs.size();
  longint unsigned flip_cycle;
  logic [63:0] words[$];

  note($sformatf("%s: %s, %0d bits flipped %s", what, memory_name(memory), targets.size(), point_name(point, iteration)));
  job = new_job(OP_DECODE, 0, FAULT_MAX_ITER, 2'b00);
  expect_status(job, ST_PARITY);
  job.check_iters = 1'b1;
  job.iters = stopped_iterations(point, iteration);
  post(job);
  post(clean_decode_job());

  // Flip once the job has written the words and before the half that reads them
  wait_fetch(serial);
  wait_decode_point(point, iteration, what);
  flip_cycle = cycle;
  foreach (targets[i]) begin
    queue_flip(targets[i].memory, targets[i].buffer, targets[i].bank, targets[i].word, targets[i].position);
    note($sformatf(
         "%s: flip buffer %0d bank %0d word %0d bit %0d",
         what,
         targets[i].buffer,
         targets[i].bank,
         targets[i].word,
         targets[i].position
         ));
  end
  apply_flips();

  wait_done(serial);
  wait_fetch(serial + 1);
  check_recovery(what, failing_read_cycle(what, flip_cycle), serial);
  wait_done(serial + 1);
  model_words(last_trace_folder(), CLEAN_MAX_ITER, slots[0].k, words);
  jobs[serial+1].data = words;
  jobs[serial+1].check_data = 1'b1;
  reap(2);
  note($sformatf("%s: iters_used %0d, expected %0d", what, jobs[serial].iters_used, jobs[serial].iters));
  check_parity_entry(what, serial, memory, address);
  frames_used += 2;
endtask

// ENCODE job with the given interleaver words flipped after the marker, then a clean encode
task automatic encode_fault(string what, stored_bit_t targets[$], int unsigned first_read, logic [63:0] address);
  job_t job;
  logic [63:0] words[$];
  logic [63:0] clean_words[$];
  bit expected[$];
  int unsigned serial = jobs.size();
  int unsigned frames_before = sink.frames();
  int unsigned bits_before = sink.bits.size();
  int unsigned length;
  int unsigned wrong = 0;
  longint unsigned flip_cycle;
  longint unsigned start;

  note($sformatf("%s: %0d interleaver words flipped, first read at inner step %0d", what, targets.size(), first_read));
  job = new_job(OP_ENCODE, 0, 1, 2'b00);
  expect_status(job, ST_PARITY);
  job.check_iters = 1'b1;
  job.iters = 0;
  fill_source(job, words);
  post(job);
  job = encode_job(clean_words);
  post(job);

  // Flip once code bits flow, so the interleaver has been filled
  wait_fetch(serial);
  start = cycle;
  while (sink.bits.size() < bits_before + MARKER_LEN + ENC_FLIP_BEATS) begin
    @(posedge clk);
    if (cycle - start > POINT_WAIT_LIMIT) begin
      fail($sformatf("%s: only %0d code bits sent", what, sink.bits.size() - bits_before));
      return;
    end
  end
  flip_cycle = cycle;
  foreach (targets[i]) begin
    queue_flip(targets[i].memory, targets[i].buffer, targets[i].bank, targets[i].word, targets[i].position);
    note($sformatf("%s: flip word %0d bit %0d", what, targets[i].word, targets[i].position));
  end
  apply_flips();

  wait_done(serial);
  wait_fetch(serial + 1);
  check_recovery(what, failing_read_cycle(what, flip_cycle), serial);
  reap(2);
  check_parity_entry(what, serial, MEM_ENC_ILV, address);

  // Frame ended by an error beat, the bits ahead of it from the reference encoder
  encode_frame(slots[0], words, outer_rows, 2, inner_rows, 1, TB_MARKER, expected);
  if (frames_before >= sink.frames()) begin
    fail($sformatf("%s: no modulator frame", what));
    return;
  end
  length = sink.frame_length(frames_before);
  if (!sink.frame_error[frames_before]) fail($sformatf("%s: frame ended without tuser", what));
  if (length == 0 || length - 1 > MARKER_LEN + first_read)
    fail($sformatf("%s: frame of %0d beats, at most %0d expected", what, length, MARKER_LEN + first_read + 1));
  for (int unsigned i = 0; i + 1 < length && i < expected.size(); i++)
    if (sink.frame_bit(frames_before, i) != expected[i]) wrong++;
  if (wrong != 0) fail($sformatf("%s: %0d of the %0d bits before the error beat differ", what, wrong, length - 1));
  else note($sformatf("%s: %0d beats, the last with tuser, the others from the reference encoder", what, length));

  encode_frame(slots[0], clean_words, outer_rows, 2, inner_rows, 1, TB_MARKER, expected);
  check_frame(frames_before + 1, expected, 1'b0, $sformatf("%s, clean encode", what));
endtask

// Slot 0 of rate 1/2 without CRC, so a clean decode completes OK, with frames queued for every decode
task automatic parity_bring_up(int unsigned decode_faults);
  slot_t cfg = make_slot(PARITY_K, 1, 16'h3, 0);
  bring_up(cfg);
  fast_memory();
  start_rx(2 * decode_faults + CLEAN_FRAMES);
  invert_interleaver();
  frames_used = 0;
  parity_jobs = 0;
  note($sformatf("K %0d, N %0d, W %0d, S %0d", cfg.k, slot_n(0), slot_n(0) / S, S));
endtask

// A data bit and the parity bit of every memory, each in a word written earlier in the same job
task automatic test_parity_memories();
  int unsigned decision_iterations[4] = '{1, 2, 2, 3};
  bit decision_parity[4] = '{1'b1, 1'b0, 1'b1, 1'b0};
  stored_bit_t targets[$];
  stored_bit_t target;
  int unsigned n;
  int unsigned bank;
  int unsigned word;
  int unsigned first;

  parity_bring_up(10);

  // Frame buffers, read in every inner half
  for (int parity_bit = 0; parity_bit < 2; parity_bit++) begin
    int unsigned iteration = parity_bit ? 2 : 1;
    target = stored_bit(MEM_FRAME, frames_used % 2, $urandom_range(S - 1), FRAME_EARLY_OFFSET + $urandom_range(8),
                        parity_bit ? FRAME_PARITY_BIT : $urandom_range(LLR_W - 1));
    targets = {target};
    decode_fault($sformatf("frame buffer %s bit", bit_kind(parity_bit)), POINT_INNER, iteration, targets,
                 target_address(target));
  end

  // E_o2i, written by the outer half and read by the next inner half
  for (int parity_bit = 0; parity_bit < 2; parity_bit++) begin
    n = pick_o2i_value(EXT_READ_STEP + $urandom_range(8));
    target = ext_bit(MEM_EXT_O2I, n, parity_bit);
    targets = {target};
    note($sformatf("E_o2i index %0d, first read %0d steps into the inner half", n, o2i_first_step(n)));
    decode_fault($sformatf("E_o2i %s bit", bit_kind(parity_bit)), POINT_INNER, 2 + parity_bit, targets,
                 target_address(target));
  end

  // E_i2o, written by the inner half and read by the outer half of the same iteration
  for (int parity_bit = 0; parity_bit < 2; parity_bit++) begin
    bank = $urandom_range(S - 1);
    n = bank * (slot_n(0) / S) + 2 * I2O_EARLY_OFFSET + $urandom_range(16);
    target = ext_bit(MEM_EXT_I2O, n, parity_bit);
    targets = {target};
    decode_fault($sformatf("E_i2o %s bit", bit_kind(parity_bit)), POINT_OUTER, 1 + parity_bit, targets,
                 target_address(target));
  end

  // Decision memory, read by the output packer after each outer half, iteration i using buffer i mod 2
  foreach (decision_iterations[i]) begin
    int unsigned iteration = decision_iterations[i];
    bit parity_bit = decision_parity[i];
    target = stored_bit(MEM_DECISION, iteration % 2, S / 2, 1, parity_bit ? DEC_PARITY_BIT :
                        $urandom_range(DEC_WORD_W - 1));
    targets = {target};
    decode_fault($sformatf("decision buffer %0d %s bit", iteration % 2, bit_kind(parity_bit)), POINT_PASS,
                 iteration, targets, target_address(target));
  end

  // Encoder interleaver, filled from the source data and read in interleaved order
  for (int parity_bit = 0; parity_bit < 2; parity_bit++) begin
    word = 0;
    first = '1;
    for (int unsigned a = 0; a < slot_n(0) / ILV_BITS; a++) begin
      int unsigned step = ilv_first_step(a);
      if (step >= ENC_FLIP_BEATS + ENC_READ_MARGIN + $urandom_range(8) && step < first) begin
        word  = a;
        first = step;
      end
    end
    target = stored_bit(MEM_ENC_ILV, 0, 0, word, parity_bit ? ILV_PARITY_BIT : $urandom_range(ILV_BITS - 1));
    targets = {target};
    encode_fault($sformatf("encoder interleaver %s bit", bit_kind(parity_bit)), targets, first,
                 target_address(target));
  end

  note("a decode after the parity errors");
  begin
    job_t job = clean_decode_job();
    int unsigned serial = jobs.size();
    logic [63:0] words[$];
    post(job);
    wait_done(serial);
    model_words(last_trace_folder(), CLEAN_MAX_ITER, slots[0].k, words);
    jobs[serial].data = words;
    jobs[serial].check_data = 1'b1;
    reap(1);
  end
endtask

// Two words of one memory flipped before the pass that reads them, the entry naming the one read first
task automatic test_parity_first_address();
  stored_bit_t targets[$];
  stored_bit_t early;
  stored_bit_t late;
  int unsigned buffer;
  int unsigned low;
  int unsigned high;
  int unsigned early_index;
  int unsigned late_index;
  int unsigned word;
  bit found;

  parity_bring_up(5);
  low = $urandom_range(S - 2);
  high = low + 1 + $urandom_range(S - 2 - low);

  // Frame buffer: every bank is read at one offset, the lowest failing bank reported, then offsets in order
  buffer = frames_used % 2;
  early = stored_bit(MEM_FRAME, buffer, low, FRAME_EARLY_OFFSET, $urandom_range(LLR_W));
  late = stored_bit(MEM_FRAME, buffer, high, FRAME_EARLY_OFFSET, $urandom_range(LLR_W));
  targets = {late, early};
  decode_fault("frame buffer, two banks at one offset", POINT_INNER, 1, targets, target_address(early));
  buffer = frames_used % 2;
  early = stored_bit(MEM_FRAME, buffer, high, FRAME_EARLY_OFFSET, $urandom_range(LLR_W));
  late = stored_bit(MEM_FRAME, buffer, low, FRAME_LATE_OFFSET, $urandom_range(LLR_W));
  targets = {late, early};
  decode_fault("frame buffer, a higher bank at an earlier offset", POINT_INNER, 1, targets, target_address(early));

  // E_o2i: the value read first lies in a word of higher address than the one read later
  found = 1'b0;
  for (int unsigned index = 0; index < slot_n(0) && !found; index++) begin
    int unsigned step = o2i_first_step(index);
    if (step < EXT_READ_STEP || step >= EXT_READ_STEP + 4 * EXT_READ_GAP || o2i_word_first_step(index) < step)
      continue;
    for (int unsigned other = 0; other < slot_n(0) && !found; other++) begin
      int unsigned later = o2i_word_first_step(other);
      if (later >= step + EXT_READ_GAP && later < step + 4 * EXT_READ_GAP &&
          target_address(ext_bit(MEM_EXT_O2I, other, 1'b1)) < target_address(ext_bit(MEM_EXT_O2I, index, 1'b1))) begin
        early_index = index;
        late_index = other;
        found = 1'b1;
      end
    end
  end
  if (!found) begin
    fail("no pair of E_o2i values read in the opposite order of their addresses");
  end else begin
    early = ext_bit(MEM_EXT_O2I, early_index, $urandom_range(1));
    late = ext_bit(MEM_EXT_O2I, late_index, $urandom_range(1));
    note($sformatf("E_o2i indices %0d and %0d, first read %0d and %0d steps into the inner half", early_index,
                   late_index, o2i_first_step(early_index), o2i_first_step(late_index)));
    targets = {late, early};
    decode_fault("E_o2i, the later address read first", POINT_INNER, 2, targets, target_address(early));
  end

  // E_i2o: a higher bank's first values are read before a lower bank's values further in
  early = ext_bit(MEM_EXT_I2O, high * (slot_n(0) / S) + I2O_EARLY_OFFSET, $urandom_range(1));
  late = ext_bit(MEM_EXT_I2O, low * (slot_n(0) / S) + I2O_LATE_OFFSET, $urandom_range(1));
  targets = {late, early};
  decode_fault("E_i2o, the later address read first", POINT_OUTER, 1, targets, target_address(early));

  // Decisions: the packer reads the banks in step order, so the last word of one bank comes before the next bank
  word = decision_words(S / 2 - 1) - 1;
  early = stored_bit(MEM_DECISION, 1, S / 2 - 1, word, $urandom_range(DEC_WORD_W));
  late = stored_bit(MEM_DECISION, 1, S / 2, 0, $urandom_range(DEC_WORD_W));
  targets = {late, early};
  decode_fault("decision memory, consecutive words of two banks", POINT_PASS, 1, targets, target_address(early));

  // Encoder interleaver: the word read first has the higher address
  found = 1'b0;
  for (int unsigned a = 1; a < slot_n(0) / ILV_BITS && !found; a++) begin
    int unsigned step = ilv_first_step(a);
    if (step < ENC_FLIP_BEATS + ENC_READ_MARGIN || step > 2 * (ENC_FLIP_BEATS + ENC_READ_MARGIN)) continue;
    for (int unsigned b = 0; b < a && !found; b++) begin
      int unsigned later = ilv_first_step(b);
      if (later >= step + ENC_READ_GAP && later < step + 4 * ENC_READ_GAP) begin
        early = stored_bit(MEM_ENC_ILV, 0, 0, a, $urandom_range(ILV_BITS));
        late = stored_bit(MEM_ENC_ILV, 0, 0, b, $urandom_range(ILV_BITS));
        found = 1'b1;
      end
    end
  end
  if (!found) begin
    fail("no pair of encoder interleaver words read in the opposite order of their addresses");
  end else begin
    targets = {late, early};
    encode_fault("encoder interleaver, the later address read first", targets, ilv_first_step(early.word),
                 target_address(early));
  end
endtask
