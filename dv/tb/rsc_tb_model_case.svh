// Decode cases with expected values from the reference model

int case_values[string];

function automatic string case_path(string name);
  return {out_dir, "/", name};
endfunction

// Read settings by name, decimal by default or hex
function automatic bit read_case(string name = "case.txt", bit hex = 1'b0);
  int fd;
  string key;
  int unsigned value;
  case_values.delete();
  fd = $fopen(case_path(name), "r");
  if (fd == 0) return 1'b0;
  forever begin
    if ((hex ? $fscanf(fd, "%s %h", key, value) : $fscanf(fd, "%s %d", key, value)) != 2) break;
    case_values[key] = int'(value);
  end
  $fclose(fd);
  return 1'b1;
endfunction

function automatic int case_get(string key, int fallback = -1);
  if (case_values.exists(key)) return case_values[key];
  if (fallback < 0) fail($sformatf("case.txt has no %s", key));
  return fallback;
endfunction

function automatic void read_symbols(string name, output logic [6:0] symbols[$]);
  int fd;
  int unsigned value;
  symbols.delete();
  fd = $fopen(case_path(name), "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", case_path(name)));
    return;
  end
  while ($fscanf(fd, "%h", value) == 1) symbols.push_back(value[6:0]);
  $fclose(fd);
endfunction

function automatic void read_words(string name, output logic [63:0] words[$]);
  int fd;
  logic [63:0] value;
  words.delete();
  fd = $fopen(case_path(name), "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", case_path(name)));
    return;
  end
  while ($fscanf(fd, "%h", value) == 1) words.push_back(value);
  $fclose(fd);
endfunction

function automatic void read_hex_rows(string name, output logic [10:0] rows[$]);
  logic [63:0] words[$];
  read_words(name, words);
  rows.delete();
  foreach (words[i]) rows.push_back(words[i][10:0]);
endfunction

// Write the vectors when the runner has not, from the case named on the command line
task automatic make_vectors();
  string case_name;
  string command;
  int status;
  if (!$value$plusargs("case=%s", case_name)) begin
    fail("no +case= given and no vectors in the output folder");
    return;
  end
  command = $sformatf("python3 dv/tb/rsc_tb_vectors.py %s %0d %0d %s%s", case_name, S, seed, out_dir,
                      algorithm_option());
  note($sformatf("running %s", command));
  status = $system(command);
  if (status != 0) fail($sformatf("vector generation exited with %0d", status));
endtask

task automatic test_model_case();
  slot_t cfg;
  logic [6:0] pre_a[$];
  logic [6:0] pre_b[$];
  logic [6:0] chan_a[$];
  logic [6:0] chan_b[$];
  int fd;
  int field[6];
  int unsigned frame_len;
  int unsigned job_count;
  int unsigned captured;
  int unsigned stalled;
  int unsigned last_sent;
  logic [31:0] value;
  int slip_frame;
  int invert_frame;

  if (!read_case()) begin
    make_vectors();
    if (!read_case()) begin
      fail("no model vectors");
      return;
    end
  end

  // Tables and slot from the case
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
  if (slot_n(0) != case_get("n")) fail($sformatf("N %0d here, %0d in the model", slot_n(0), case_get("n")));
  setup_rings(4, 4);
  reg_write(REG_IRQ_ENABLE, 32'h1f);
  frame_len = MARKER_LEN + slot_n(0);
  job_count = case_get("jobs");

  // Receive path
  reg_write(REG_RX_CHAN, 32'(case_get("enable_a")) | (32'(case_get("enable_b")) << 1) | (32'(case_get("weight_a"
            )) << 8) | (32'(case_get("weight_b")) << 12));
  reg_write(REG_RX_SLOT, 0);
  reg_write(REG_MARKER_LO, 32'(case_get("marker_lo")));
  reg_write(REG_MARKER_HI, 32'(case_get("marker_hi")));
  reg_write(REG_SYNC_THRESH, 32'(case_get("acquire")) | (32'(case_get("track")) << 16));
  reg_write(REG_FLYWHEEL, 32'(case_get("misses")));
  enable(1'b1, 1'b1);
  src_a.gap_pct = 10;
  src_b.gap_pct = 10;

  // Queue the whole stream, with the slip and inversion of the case
  read_symbols("pre_a.hex", pre_a);
  read_symbols("pre_b.hex", pre_b);
  read_symbols("chan_a.hex", chan_a);
  read_symbols("chan_b.hex", chan_b);
  foreach (pre_a[i]) src_a.queue.push_back(pre_a[i]);
  foreach (pre_b[i]) src_b.queue.push_back(pre_b[i]);
  foreach (chan_a[i]) src_a.queue.push_back(chan_a[i]);
  foreach (chan_b[i]) src_b.queue.push_back(chan_b[i]);
  slip_frame   = case_get("slip_frame", 1000);
  invert_frame = case_get("invert_frame", 1000);
  if (slip_frame < 1000)
    src_a.slip(pre_a.size() + slip_frame * frame_len + case_get("slip_offset"), case_get("slip_shift"));
  if (invert_frame < 1000) src_b.invert(pre_b.size() + invert_frame * frame_len, src_b.queue.size());

  // Count the preamble frames captured, once the first job frame has started or the input has stopped
  stalled   = 0;
  last_sent = 0;
  while (src_a.sent < pre_a.size() + MARKER_LEN + 250 && stalled < 1000) begin
    @(posedge clk);
    stalled   = (src_a.sent == last_sent) ? stalled + 1 : 0;
    last_sent = src_a.sent;
  end
  reg_read(REG_STAT_FRAMES, value);
  captured = value;
  note($sformatf("%0d of %0d preamble frames captured", captured, case_get("preamble")));

  // Every frame is the same in a case marked so, and the preamble frames then run as real jobs
  if (case_get("same", 0) != 0) begin
    job_count += captured;
    captured = 0;
  end
  for (int i = 0; i < int'(captured); i++) begin
    job_t job = decode_job(1);
    post(job);
  end

  // Job frames with their expected results
  fd = $fopen(case_path("jobs.txt"), "r");
  if (fd == 0) begin
    fail("cannot open jobs.txt");
    return;
  end
  for (int j = 0; j < int'(job_count); j++) begin
    job_t job;
    if (j >= case_get("jobs")) begin
      $rewind(fd);
    end
    if ($fscanf(fd, "%d %d %d %d %d %d", field[0], field[1], field[2], field[3], field[4], field[5]) != 6) begin
      fail($sformatf("jobs.txt line %0d unreadable", j + 1));
      break;
    end
    job = new_job(OP_DECODE, 0, field[0], 2'(field[1]));
    job.status_mask = status_bit(ST_OK) | status_bit(ST_CRC_FAIL);
    if (field[2] != 0) begin
      job.status_mask = 8'(1) << field[3];
      job.check_iters = 1'b1;
      job.iters = field[4];
      job.check_corrected = 1'b1;
      job.corrected = field[5];
      job.check_data = 1'b1;
      read_words($sformatf("job%0d.hex", j % case_get("jobs")), job.data);
`ifndef RSC_GATE_LEVEL
      dut.u_decoder.u_ext_mon.expect_trace(job.out_addr, case_path($sformatf("trace%0d", j % case_get("jobs"))));
`endif
      if (j < slip_frame && invert_frame >= 1000) begin
        job.check_sync = 1'b1;
        job.sync_valid = 1'b1;
        job.sync_offset = 0;
        job.inverted = 1'b0;
        job.flywheel = 1'b0;
      end
    end
    post(job);
  end
  $fclose(fd);

  reap(captured + job_count);
  reg_read(REG_STAT_FRAMES, value);
  note($sformatf("%0d frames captured in all", value));
endtask
