// Random job sequences drawn by dv/tb/rsc_tb_random.py

localparam int unsigned RANDOM_FIELDS = 12;
localparam int unsigned RANDOM_REPORT_CYCLES = 20_000;

function automatic slot_t phase_slot(int unsigned slot);
  slot_t cfg;
  string prefix = $sformatf("slot%0d_", slot);
  cfg.k = case_get({prefix, "k"});
  cfg.period = case_get({prefix, "period"});
  cfg.mask = 16'(case_get({prefix, "mask"}));
  cfg.f1 = case_get({prefix, "f1"});
  cfg.f2 = case_get({prefix, "f2"});
  cfg.crc_len = case_get({prefix, "crc_len"});
  cfg.crc_poly = 32'(case_get({prefix, "crc_poly"}));
  cfg.scale = case_get({prefix, "scale"});
  cfg.algorithm = case_get({prefix, "rule"});
  return cfg;
endfunction

function automatic void read_frame_bits(string name, output bit bits[$]);
  int fd;
  int value;
  bits.delete();
  fd = $fopen(case_path(name), "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", case_path(name)));
    return;
  end
  while ($fscanf(fd, "%d", value) == 1) bits.push_back(value[0]);
  $fclose(fd);
endfunction

// Wait until the preamble has been taken, then count the frames it left in the store
task automatic count_preamble(int unsigned start_sent, int unsigned preamble_len, output int unsigned captured);
  bit use_a = case_get("enable_a") != 0;
  int unsigned stalled = 0;
  int unsigned last_sent = use_a ? src_a.sent : src_b.sent;
  int unsigned source_sent;
  logic [31:0] value;
  forever begin
    source_sent = use_a ? src_a.sent : src_b.sent;
    if (source_sent - start_sent >= preamble_len + MARKER_LEN + 250 || stalled >= 1000) break;
    @(posedge clk);
    stalled   = (source_sent == last_sent) ? stalled + 1 : 0;
    last_sent = source_sent;
  end
  reg_read(REG_STAT_FRAMES, value);
  captured = value;
endtask

// One configuration: tables, slots, rings and receive path, then the drawn jobs in groups
task automatic random_phase(string folder);
  logic [6:0] symbols[$];
  logic [63:0] words[$];
  bit frame[$];
  int field[RANDOM_FIELDS];
  int fd;
  int unsigned rx_slot;
  int unsigned pre_len;
  int unsigned start_sent;
  int unsigned captured;
  int unsigned group_count;
  int unsigned encode_index[$];
  int unsigned encode_frame[$];
  job_t job;
  logic [31:0] value;

  if (!read_case({folder, "/case.txt"}, 1'b1)) begin
    fail($sformatf("no settings in %s", case_path(folder)));
    return;
  end
  rx_slot = case_get("rx_slot");

  // Tables and slots
  read_hex_rows({folder, "/outer.hex"}, outer_rows);
  read_hex_rows({folder, "/inner.hex"}, inner_rows);
  load_tables(outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"));
  for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
    if (case_values.exists($sformatf("slot%0d_k", s))) begin
      program_slot(s, phase_slot(s));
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
  note($sformatf("random: %0d of %0d preamble frames captured", captured, case_get("preamble")));
  for (int unsigned i = 0; i < captured; i++) begin
    job = new_job(OP_DECODE, rx_slot, 1, 2'b00);
    job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
    job.check_iters = 1'b1;
    job.iters = 1;
    post(job);
  end
  if (captured != 0) reap(captured);

  // Drawn jobs
  fd = $fopen(case_path({folder, "/jobs.txt"}), "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s/jobs.txt", folder));
    return;
  end
  group_count = 0;
  for (int j = 0; j < case_get("jobs"); j++) begin
    int got = 0;
    for (int i = 0; i < RANDOM_FIELDS; i++) got += $fscanf(fd, "%d", field[i]);
    if (got != RANDOM_FIELDS) begin
      fail($sformatf("%s/jobs.txt line %0d unreadable", folder, j + 1));
      break;
    end
    job = new_job(8'(field[0]), field[1], field[2], 2'(field[3]));
    if (8'(field[0]) == OP_ENCODE) begin
      expect_status(job, ST_OK);
      read_words($sformatf("%s/source%0d.hex", folder, j), words);
      foreach (words[i]) mem.poke(job.in_addr + 64'(8 * i), words[i]);
      encode_index.push_back(j);
      encode_frame.push_back(sink.frames() + encode_index.size() - 1);
    end else if (field[4] != 0) begin
      job.status_mask = 8'(1) << field[5];
      job.check_iters = 1'b1;
      job.iters = field[6];
      job.check_corrected = 1'b1;
      job.corrected = field[7];
      job.check_data = 1'b1;
      read_words($sformatf("%s/job%0d.hex", folder, j), job.data);
`ifndef RSC_GATE_LEVEL
      dut.u_decoder.u_ext_mon.expect_trace(job.out_addr, case_path($sformatf("%s/trace%0d", folder, j)));
`endif
      if (field[10] != 0) begin
        job.check_sync = 1'b1;
        job.sync_valid = 1'b1;
        job.sync_offset = 0;
        job.inverted = field[11][0];
        job.flywheel = 1'b0;
      end
    end else begin
      job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
    end
    post(job);
    group_count++;

    // Reap the group, check its modulator frames and leave the drawn gap
    if (field[8] != 0) begin
      reap(group_count);
      foreach (encode_index[i]) begin
        read_frame_bits($sformatf("%s/frame%0d.txt", folder, encode_index[i]), frame);
        check_frame(encode_frame[i], frame, 1'b0, $sformatf("random job %0d", encode_index[i]));
      end
      encode_index.delete();
      encode_frame.delete();
      group_count = 0;
      wait_cycles(field[9]);
    end
  end
  $fclose(fd);
  reg_read(REG_STAT_FRAMES, value);
  note($sformatf("random: %0d frames captured in the phase", value));
endtask

// Report progress from the ports and the monitors, without register reads that would share the APB master
task automatic random_progress();
  int busy;
  int inner_halves;
  int outer_halves;

  forever begin
    wait_cycles(RANDOM_REPORT_CYCLES);

    // Read the decoder's progress from the extrinsic monitor, which the netlist lacks
    busy = -1;
    inner_halves = -1;
    outer_halves = -1;
`ifndef RSC_GATE_LEVEL
    busy = int'(dut.u_decoder.u_ext_mon.busy);
    inner_halves = int'(dut.u_decoder.u_ext_mon.inner_halves);
    outer_halves = int'(dut.u_decoder.u_ext_mon.outer_halves);
`endif

    note($sformatf(
         "random: %0d of %0d jobs fetched and %0d done, decoder busy %0d after %0d inner and %0d outer halves (-1 at gate level), %0d and %0d symbols sent, %0d and %0d queued, tready %b%b, %0d modulator frames",
         fetch_ptr,
         jobs.size(),
         done_ptr,
         busy,
         inner_halves,
         outer_halves,
         src_a.sent,
         src_b.sent,
         src_a.queue.size(),
         src_b.queue.size(),
         s_a_tready,
         s_b_tready,
         sink.frames()
         ));
  end
endtask

// Phases drawn from the seed plus the test's offset, with a reset between them
task automatic test_random();
  int unsigned offset = 0;
  int unsigned draw;
  int unsigned phases;

  void'($value$plusargs("seed_offset=%d", offset));
  draw = seed + offset;
  note($sformatf("random: draw seed %0d (seed %0d, offset %0d)", draw, seed, offset));
  fork
    random_progress();
  join_none
  run_script($sformatf("python3 dv/tb/rsc_tb_random.py %s %0d %s", build_name(), draw, out_dir));
  if (errors != 0 || !read_case("random.txt", 1'b1)) begin
    if (errors == 0) fail("no random.txt from the generator");
    return;
  end
  phases = case_get("phases");
  for (int p = 0; p < int'(phases); p++) begin
    if (p != 0) begin
      note($sformatf("random: reset before phase %0d", p));
      src_a.flush();
      src_b.flush();
      apply_reset(10);
    end
    note($sformatf("random: phase %0d", p));
    random_phase($sformatf("p%0d", p));
  end
endtask
