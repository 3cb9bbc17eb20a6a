// Loopback, AXI outstanding, abort count and general inner code tests

localparam int unsigned ABORT_INTO_HALF = 40;
localparam longint unsigned HALF_WAIT_LIMIT = 400_000;
localparam int unsigned HOLD_LATENCY = 250;
localparam int unsigned BURSTS_ALLOWED = 2;

// Run a vector script of the testbench and fail on a non-zero exit
task automatic run_script(string command);
  int status;
  note($sformatf("running %s", command));
  status = $system(command);
  if (status != 0) fail($sformatf("%s exited with %0d", command, status));
endtask

function automatic string build_name();
  return (S >= 8) ? "large" : "small";
endfunction

// Slot from the case file written by a vector script
function automatic slot_t case_slot();
  slot_t cfg;
  cfg.k = case_get("k");
  cfg.period = case_get("period");
  cfg.mask = 16'(case_get("mask"));
  cfg.f1 = case_get("f1");
  cfg.f2 = case_get("f2");
  cfg.crc_len = case_get("crc_len");
  cfg.crc_poly = 32'(case_get("crc_poly"));
  cfg.scale = case_get("scale");
  cfg.algorithm = case_get("rule");
  return cfg;
endfunction

// ENCODE job, its modulator frame through the model's channel on both inputs, then a DECODE job on it
task automatic test_loopback();
  string rate;
  string options = "";
  string inner_name;
  string ebn0;
  logic [63:0] words[$];
  bit frame[$];
  job_t job;
  int fd;
  int unsigned frames_before;

  if (!$value$plusargs("rate=%s", rate)) begin
    fail("no +rate= given");
    return;
  end
  if ($value$plusargs("inner=%s", inner_name)) options = {" --inner ", inner_name};
  if ($value$plusargs("ebn0=%s", ebn0)) options = {options, " --ebn0 ", ebn0};
  options = {options, algorithm_option()};
  run_script($sformatf(
             "python3 dv/tb/rsc_tb_loopback.py setup %s %s %0d %s%s", rate, build_name(), seed, out_dir, options));
  if (errors != 0 || !read_case()) return;

  // Encode the model's source words
  read_hex_rows("outer.hex", outer_rows);
  read_hex_rows("inner.hex", inner_rows);
  load_tables(outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"));
  program_slot(0, case_slot());
  setup_rings(4, 4);
  reg_write(REG_MARKER_LO, 32'(case_get("marker_lo")));
  reg_write(REG_MARKER_HI, 32'(case_get("marker_hi")));
  enable(1'b1, 1'b0);
  job = new_job(OP_ENCODE, 0, 1, 2'b00);
  expect_status(job, ST_OK);
  read_words("source.hex", words);
  foreach (words[i]) mem.poke(job.in_addr + 64'(8 * i), words[i]);
  frames_before = sink.frames();
  post(job);
  reap(1);
  encode_frame(slots[0], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), {
               32'(case_get("marker_hi")), 32'(case_get("marker_lo"))}, frame);
  check_frame(frames_before, frame, 1'b0, "loopback encode");
  if (sink.frames() <= frames_before) return;

  // Hand the modulator stream to the model's channel
  fd = $fopen(case_path("mod_frame.txt"), "w");
  for (int unsigned i = 0; i < sink.frame_length(frames_before); i++)
    $fdisplay(fd, "%0d", sink.frame_bit(frames_before, i));
  $fclose(fd);
  run_script($sformatf(
             "python3 dv/tb/rsc_tb_loopback.py link %s %s %0d %s%s", rate, build_name(), seed, out_dir, options));
  if (errors != 0) return;

  // Decode the received frame as a model case, the rings kept
  enable(1'b0, 1'b0);
  test_model_case();
endtask

// Wait until the decoder runs the given half with this many outer halves completed
task automatic wait_half(bit outer, int unsigned completed, string what);
  longint unsigned start = cycle;
`ifdef RSC_GATE_LEVEL
  fail($sformatf("%s: the half is read from the extrinsic monitor, which the netlist does not have", what));
`else
  forever begin
    @(posedge clk);
    if (dut.u_decoder.u_ext_mon.busy && dut.u_decoder.u_ext_mon.outer_halves == completed &&
        (outer ? dut.u_decoder.u_ext_mon.in_outer && dut.u_decoder.u_ext_mon.inner_halves == completed + 1 :
                 dut.u_decoder.u_ext_mon.in_inner && dut.u_decoder.u_ext_mon.inner_halves == completed))
      break;
    if (cycle - start > HALF_WAIT_LIMIT) begin
      fail($sformatf("%s: half never reached", what));
      break;
    end
  end
`endif
endtask

// Abort in iteration 1 and in later halves, each completion counting the outer halves that had completed
task automatic test_abort_iters();
  slot_t cfg = make_slot(1024, 1, 16'h3, 1);
  bit outer[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
  int unsigned completed[4] = '{0, 0, 2, 3};
  job_t job;
  int unsigned serial;
  string what;

  bring_up(cfg);
  fast_memory();
  start_rx(7);
  foreach (outer[i]) begin
    what = $sformatf("abort in the %s half of iteration %0d", outer[i] ? "outer" : "inner", completed[i] + 1);
    note(what);
    serial = jobs.size();
    job = decode_job(16);
    expect_status(job, ST_ABORTED);
    job.check_iters = 1'b1;
    job.iters = completed[i];
    post(job);
    wait_fetch(serial);
    wait_half(outer[i], completed[i], what);
    wait_cycles(ABORT_INTO_HALF);
    abort_job(jobs[serial].index);
`ifndef RSC_GATE_LEVEL
    if (dut.u_decoder.u_ext_mon.outer_halves != completed[i])
      fail($sformatf("%s: an outer half completed while the abort was written", what));
`endif
    reap(1);
    note($sformatf("%s: iters_used %0d, expected %0d", what, jobs[serial].iters_used, completed[i]));
  end

  note("a decode after the aborts");
  job = decode_job(2);
  post(job);
  reap(1);
endtask

// Bursts of the job in flight, in issue order
logic [63:0] read_bursts[$];
int unsigned read_beats[$];
logic [63:0] write_bursts[$];
int unsigned write_beats[$];
bit response_is_data[$];
int unsigned data_responses_due;
bit watch_bursts;

always @(posedge clk) begin
  if (!rst_n) begin
    response_is_data.delete();
    data_responses_due = 0;
  end else begin
    if (m_axi_arvalid && m_axi_arready && !in_sq(m_axi_araddr) && watch_bursts) begin
      read_bursts.push_back(m_axi_araddr);
      read_beats.push_back(int'(m_axi_arlen) + 1);
    end
    if (m_axi_awvalid && m_axi_awready) begin
      response_is_data.push_back(!in_cq(m_axi_awaddr));
      if (in_cq(m_axi_awaddr)) begin
        if (watch_bursts && data_responses_due != 0)
          fail($sformatf("completion write issued with %0d data write responses outstanding", data_responses_due));
      end else begin
        data_responses_due++;
        if (watch_bursts) begin
          write_bursts.push_back(m_axi_awaddr);
          write_beats.push_back(int'(m_axi_awlen) + 1);
        end
      end
    end
    if (m_axi_bvalid && m_axi_bready && response_is_data.size() != 0)
      if (response_is_data.pop_front()) data_responses_due--;
    if (watch_bursts && (mem.read_outstanding > BURSTS_ALLOWED || mem.write_outstanding > BURSTS_ALLOWED))
      fail($sformatf("%0d reads and %0d writes outstanding", mem.read_outstanding, mem.write_outstanding));
  end
end

// Bursts into a buffer must cover it from its start in address order, again for every pass of a decode
function automatic void check_bursts(string what, logic [63:0] bursts[$], int unsigned beats[$], logic [63:0] base,
                                     int unsigned words);
  logic [63:0] limit = base + 64'(8 * words);
  logic [63:0] next = base;
  int unsigned passes = 0;
  int unsigned count = 0;
  foreach (bursts[i]) begin
    if (bursts[i] < base || bursts[i] >= limit) continue;
    if (bursts[i] == base && next == limit) next = base;
    if (bursts[i] == base) passes++;
    if (bursts[i] != next) begin
      fail($sformatf("%s: burst %0d at 0x%016h, expected 0x%016h", what, count, bursts[i], next));
      return;
    end
    next = bursts[i] + 64'(8 * beats[i]);
    count++;
  end
  if (next != limit) fail($sformatf("%s: bursts end at 0x%016h, expected 0x%016h", what, next, limit));
  note($sformatf("%s: %0d bursts in address order over %0d words, %0d passes", what, count, words, passes));
endfunction

// Memory that holds read data and write responses, so the AXI manager reaches its two bursts each way
task automatic test_axi_outstanding();
  logic [63:0] words[$];
  bit frame[$];
  job_t job;
  int unsigned frames_before;
  int unsigned serial;

  // A long block written and read in many bursts
  run_script($sformatf("python3 dv/tb/rsc_tb_vectors.py axi_outstanding %s %0d %s", build_name(), seed, out_dir));
  if (errors != 0 || !read_case()) return;
  read_hex_rows("outer.hex", outer_rows);
  read_hex_rows("inner.hex", inner_rows);
  load_tables(outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"));
  program_slot(0, case_slot());
  setup_rings(4, 4);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  reg_write(REG_MARKER_LO, 32'(case_get("marker_lo")));
  reg_write(REG_MARKER_HI, 32'(case_get("marker_hi")));
  enable(1'b1, 1'b0);
  fast_memory();
  mem.read_latency  = HOLD_LATENCY;
  mem.write_latency = HOLD_LATENCY;
  note($sformatf("read data and write responses held for %0d cycles", HOLD_LATENCY));

  note("encode reads");
  frames_before = sink.frames();
  serial = jobs.size();
  job = encode_job(words);
  read_bursts.delete();
  watch_bursts = 1'b1;
  post(job);
  reap(1);
  watch_bursts = 1'b0;
  check_bursts("encode reads", read_bursts, read_beats, jobs[serial].in_addr, data_words(0));
  encode_frame(slots[0], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), TB_MARKER, frame);
  check_frame(frames_before, frame, 1'b0, "encode with held read data");
  if (mem.max_read_outstanding < BURSTS_ALLOWED)
    fail($sformatf("at most %0d read bursts outstanding, expected %0d", mem.max_read_outstanding, BURSTS_ALLOWED));

  // The decode of a model frame writes its words after every iteration
  note("decode writes");
  enable(1'b0, 1'b0);
  write_bursts.delete();
  data_responses_due = 0;
  watch_bursts = 1'b1;
  test_model_case();
  watch_bursts = 1'b0;
  if (jobs.size() != 0) begin
    job = jobs[jobs.size()-1];
    check_bursts("decode writes", write_bursts, write_beats, job.out_addr, job.data.size());
  end
  if (mem.max_write_outstanding < BURSTS_ALLOWED)
    fail($sformatf("at most %0d write bursts outstanding, expected %0d", mem.max_write_outstanding, BURSTS_ALLOWED));
  note($sformatf("at most %0d reads and %0d writes outstanding", mem.max_read_outstanding, mem.max_write_outstanding));
endtask

// Back-to-back decodes at K = 8192, rate 1/2, exactly 8 iterations, with an inner code named on the command line
task automatic test_throughput_gen();
  slot_t cfg = make_slot(8192, 1, 16'h3, 2);
  int unsigned count = (S >= 8) ? 4 : 3;
  real target = (S >= 8) ? 18.0 : 4.8;
  string inner_name = "rec_4_n";
  real cycles_per_job;
  real mbits;
  job_t job;

  // Tables from the model's code list
  void'($value$plusargs("inner=%s", inner_name));
  run_script($sformatf(
             "python3 dv/tb/rsc_tb_loopback.py setup 1_2 %s %0d %s --inner %s", build_name(), seed, out_dir, inner_name
             ));
  if (errors != 0 || !read_case()) return;
  read_hex_rows("outer.hex", outer_rows);
  read_hex_rows("inner.hex", inner_rows);
  load_tables(outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"));
  program_slot(0, cfg);
  setup_rings(4, 4);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  reg_write(REG_MARKER_LO, TB_MARKER[31:0]);
  reg_write(REG_MARKER_HI, TB_MARKER[63:32]);
  enable(1'b1, 1'b0);

  // Same run as the throughput test with the default codes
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
  $display("throughput: %0.0f cycles per job with inner code %s, %0.2f Mbit/s at 64 MHz, target %0.1f Mbit/s",
           cycles_per_job, inner_name, mbits, target);
  if (mbits < target) fail($sformatf("throughput %0.2f Mbit/s below the target %0.1f", mbits, target));
endtask
