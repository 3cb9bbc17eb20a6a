// Two-step engine tests at the top level

localparam int unsigned STEPS_FAULT_JOBS = 7;
localparam int unsigned STEPS_ABORT_MAX_ITER = 16;
localparam int unsigned STEPS_WRITE_ERROR_MAX_ITER = 4;
localparam int unsigned STEPS_THROUGHPUT_K = 8192;
localparam int unsigned STEPS_THROUGHPUT_JOBS = 2;
localparam int unsigned STEPS_LONG_MAX_ITER = 16;
localparam longint unsigned STEPS_FRAME_CLOCKS = 16_456;

// Budgets of a large build with two-step engines, SOVA then max-log-MAP
localparam longint unsigned STEPS_BUDGET_8[2] = '{13_960, 14_730};
localparam longint unsigned STEPS_BUDGET_16[2] = '{27_320, 28_860};

// Jobs of the selected algorithm that the extrinsic monitor saw stop inside a half
function automatic int unsigned stops_in_half();
`ifdef RSC_GATE_LEVEL
  return 0;
`else
  return map_stopped_in_half[default_algorithm()];
`endif
endfunction

task automatic expect_stop_in_half(string what, int unsigned earlier);
`ifdef RSC_GATE_LEVEL
  fail($sformatf("%s: the half is read from the extrinsic monitor, which the netlist does not have", what));
`else
  if (stops_in_half() == earlier) fail($sformatf("%s: the job did not stop inside a half", what));
`endif
endtask

// Clean decode behind a stopped job, checked against the model's decisions for its frame
task automatic check_clean_decode(int unsigned serial);
  logic [63:0] words[$];
  wait_done(serial);
  model_words(last_trace_folder(), CLEAN_MAX_ITER, slots[0].k, words);
  jobs[serial].data = words;
  jobs[serial].check_data = 1'b1;
endtask

// Abort a decode a few clocks into a half, then decode the next frame clean
task automatic steps_abort(bit outer, int unsigned completed);
  string what = $sformatf("abort in the %s half of iteration %0d", outer ? "outer" : "inner", completed + 1);
  int unsigned serial = jobs.size();
  int unsigned stopped = stops_in_half();
  longint unsigned abort_cycle;
  job_t job;

  note(what);
  job = decode_job(STEPS_ABORT_MAX_ITER);
  expect_status(job, ST_ABORTED);
  job.iters = completed;
  post(job);
  post(clean_decode_job());
  wait_fetch(serial);
  wait_half(outer, completed, what);
  wait_cycles(ABORT_INTO_HALF);
  abort_job(jobs[serial].index);
  abort_cycle = cycle;

  wait_done(serial);
  wait_fetch(serial + 1);
  check_recovery(what, abort_cycle, serial);
  expect_stop_in_half(what, stopped);
  check_clean_decode(serial + 1);
  reap(2);
  frames_used += 2;
endtask

// Error response to the first data write, which comes in the decision pass beside the inner half of iteration 2
task automatic steps_write_error();
  string what = "error response to the first data write";
  int unsigned serial = jobs.size();
  int unsigned stopped = stops_in_half();
  job_t job;

  note(what);
  job = decode_job(STEPS_WRITE_ERROR_MAX_ITER);
  expect_status(job, ST_BUS_ERR);
  job.iters = 1;
  mem.inject_error(1'b1, job.out_addr, job.out_addr + 64'(8 * data_words(0)) - 1, AXI_RESP_SLVERR, 1);
  post(job);
  post(clean_decode_job());

  wait_done(serial);
  wait_fetch(serial + 1);
  check_recovery(what, mem.last_injected_cycle, serial);
  expect_stop_in_half(what, stopped);
  check_clean_decode(serial + 1);
  reap(2);
  expect_error(ERR_SRC_BUS, {2'b00, BUS_KIND_WRITE, 2'b00, AXI_RESP_SLVERR}, jobs[serial].index,
               mem.last_injected_addr);
  mem.clear_errors();
  reg_write(REG_IRQ_STATUS, 32'h1f);
  frames_used += 2;
endtask

// Parity error on a read inside a half, then a clean decode
task automatic steps_parity(string what, decode_point_e point, int unsigned iteration, stored_bit_t target);
  stored_bit_t targets[$] = '{target};
  int unsigned stopped = stops_in_half();
  decode_fault(what, point, iteration, targets, target_address(target));
  expect_stop_in_half(what, stopped);
endtask

// E_o2i value first read by the last step of a clock, at or after the given step
function automatic int unsigned pick_o2i_last_step(int unsigned step);
  int unsigned w = slot_n(0) / S;
  while (step < w) begin
    int unsigned n = pick_o2i_value(step);
    int unsigned first = o2i_first_step(n);
    if (first < step) break;
    if (first % STEPS == STEPS - 1) return n;
    step = first + 1;
  end
  fail($sformatf("no E_o2i value first read by step %0d of a clock", STEPS));
  return 0;
endfunction

// The failing read of the last flips came through the given port
function automatic void expect_read_port(string what, int unsigned port);
  if (!flip_read_ports[port])
    fail($sformatf("%s: the failing read was on port %s, expected port %s", what, port_names(flip_read_ports),
                   port_names(2'(1) << port)));
endfunction

// Abort, AXI error response and parity error inside the halves of a decode, each within the recovery bound
task automatic test_steps_recovery();
  stored_bit_t target;
  int unsigned bank;
  int unsigned word;
  int unsigned n;

  parity_bring_up(STEPS_FAULT_JOBS);

  // Aborts in both halves
  steps_abort(1'b0, 1);
  steps_abort(1'b1, 0);
  steps_abort(1'b1, 2);

  // Bus error in the decision pass
  steps_write_error();

  // Frame buffer, E_o2i and E_i2o reads inside their halves. The frame symbol and the E_o2i value are read by the last
  // step of a clock, which takes the last port (port B at two steps a clock).
  bank   = $urandom_range(S - 1);
  word   = FRAME_EARLY_OFFSET + STEPS * $urandom_range(8 / STEPS) + STEPS - 1;
  target = stored_bit(MEM_FRAME, frames_used % 2, bank, word, $urandom_range(LLR_W - 1));
  steps_parity("frame buffer", POINT_INNER, 1, target);
  expect_read_port("frame buffer", STEPS - 1);
  n = pick_o2i_last_step(EXT_READ_STEP + $urandom_range(8));
  note($sformatf("E_o2i index %0d, first read %0d steps into the inner half", n, o2i_first_step(n)));
  steps_parity("E_o2i", POINT_INNER, 2, ext_bit(MEM_EXT_O2I, n, 1'b0));
  expect_read_port("E_o2i", STEPS - 1);
  bank = $urandom_range(S - 1);
  n = bank * (slot_n(0) / S) + 2 * I2O_EARLY_OFFSET + $urandom_range(16);
  steps_parity("E_i2o", POINT_OUTER, 1, ext_bit(MEM_EXT_I2O, n, 1'b0));

  reg_expect(REG_STAT_BASE + 12'h0C, 3, '1, "STAT_PARITY");
  reg_expect(REG_STAT_BASE + 12'h10, 1, '1, "STAT_BUS_ERR");
  reg_expect(REG_STAT_BASE + 12'h14, 3, '1, "STAT_ABORTED");
endtask

// Decode cycles of single jobs at K = 8192, rate 1/2, memory latency 40, each job posted once its frame is captured.
// Jobs of 8 iterations must take fewer cycles than a frame takes to arrive, a job of 16 iterations (+iterations=16)
// must stay within the budget of 16 iterations.
task automatic test_steps_throughput();
  slot_t cfg = make_slot(STEPS_THROUGHPUT_K, 1, 16'h3, 2);
  string inner_name = "acc";
  int unsigned budget = (default_algorithm() == 2) ? 1 : 0;
  int unsigned iterations = 8;
  int unsigned count;
  longint unsigned cycles;
  job_t job;

  // Tables of the inner code named on the command line
  void'($value$plusargs("inner=%s", inner_name));
  void'($value$plusargs("iterations=%d", iterations));
  if (iterations != 8 && iterations != STEPS_LONG_MAX_ITER) begin
    fail($sformatf("+iterations=%0d, expected 8 or %0d", iterations, STEPS_LONG_MAX_ITER));
    return;
  end
  count = (iterations == 8) ? STEPS_THROUGHPUT_JOBS : 1;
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
  fast_memory();
  mem.read_latency  = 40;
  mem.write_latency = 40;
  start_rx(count + 3);
  note($sformatf("%s, inner code %s, S = %0d, STEPS = %0d, %0d iterations", algorithm_name(), inner_name, S, STEPS,
                 iterations));

  // Jobs of exactly the given iterations
  for (int unsigned i = 0; i < count; i++) begin
    wait_frames(i + 1, "frame of the throughput job");
    job = decode_job(iterations);
    post(job);
    wait_done(i, 400_000 * iterations / 8);
    cycles = jobs[i].done_cycle - jobs[i].fetch_cycle;
    if (iterations == 8) begin
      $display("throughput: job %0d, 8 iterations in %0d cycles, budget %0d, frame %0d clocks", i, cycles,
               STEPS_BUDGET_8[budget], STEPS_FRAME_CLOCKS);
      if (jobs[i].done_cycle == 0 || cycles >= STEPS_FRAME_CLOCKS)
        fail($sformatf(
             "8 iterations took %0d cycles, not fewer than the %0d clocks of a frame", cycles, STEPS_FRAME_CLOCKS));
    end else begin
      $display("throughput: job %0d, %0d iterations in %0d cycles, budget %0d", i, iterations, cycles,
               STEPS_BUDGET_16[budget]);
      if (jobs[i].done_cycle == 0 || cycles >= STEPS_BUDGET_16[budget])
        fail($sformatf("%0d iterations took %0d cycles, not fewer than the budget of %0d", iterations, cycles,
                       STEPS_BUDGET_16[budget]));
    end
  end
  reap(count);
endtask
