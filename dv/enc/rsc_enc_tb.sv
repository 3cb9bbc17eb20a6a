// Encoder testbench

module rsc_enc_tb;
  import rsc_pkg::*;
  import rsc_tb_util_pkg::*;

  parameter int unsigned S = 8;
  parameter int unsigned STEPS = 1;

  localparam int unsigned CFG_VALUES = 18 + CRC_COLS;
  localparam int unsigned RECOVERY_LIMIT = 256;
  localparam int unsigned PARITY_FLIP_BEATS = 20;
  localparam int unsigned MAX_CYCLES = 4_000_000;

  // Events applied to a job, as written by the vector script
  localparam int EV_NONE = 0;
  localparam int EV_ABORT_STREAM = 1;
  localparam int EV_ABORT_FILL = 2;
  localparam int EV_BUS_ERR = 3;
  localparam int EV_PARITY = 4;
  localparam int EV_RESET = 5;

  logic clk;
  logic rst_n = 1'b0;
  longint unsigned cycle;

  rsc_tb_clock #(
      .MAX_CYCLES(MAX_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Encoder and its surroundings
  rsc_job_if job ();
  rsc_axi_rd_if enc_rd ();
  rsc_axi_rd_if desc_rd ();
  rsc_axi_wr_if cpl_wr ();
  rsc_axi_wr_if dma_wr ();

  logic [MARKER_LEN-1:0] marker;
  logic m_mod_tvalid;
  logic m_mod_tready;
  logic [0:0] m_mod_tdata;
  logic m_mod_tlast;
  logic [0:0] m_mod_tuser;

  rsc_encoder dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (job),
      .rd          (enc_rd),
      .marker      (marker),
      .m_mod_tvalid(m_mod_tvalid),
      .m_mod_tready(m_mod_tready),
      .m_mod_tdata (m_mod_tdata),
      .m_mod_tlast (m_mod_tlast),
      .m_mod_tuser (m_mod_tuser)
  );

  rsc_tb_mgr_mem bus (
      .clk    (clk),
      .rst_n  (rst_n),
      .desc_rd(desc_rd),
      .enc_rd (enc_rd),
      .cpl_wr (cpl_wr),
      .dma_wr (dma_wr)
  );

  rsc_tb_mod_sink sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_mod_tvalid),
      .tready(m_mod_tready),
      .tdata (m_mod_tdata),
      .tlast (m_mod_tlast),
      .tuser (m_mod_tuser)
  );

  // The other manager clients stay quiet
  assign desc_rd.req_valid = 1'b0;
  assign desc_rd.req_addr = '0;
  assign desc_rd.req_len = '0;
  assign desc_rd.data_ready = 1'b1;
  assign cpl_wr.req_valid = 1'b0;
  assign cpl_wr.req_addr = '0;
  assign cpl_wr.req_len = '0;
  assign cpl_wr.data_valid = 1'b0;
  assign cpl_wr.data = '0;
  assign cpl_wr.data_strb = '0;
  assign cpl_wr.data_last = 1'b0;
  assign dma_wr.req_valid = 1'b0;
  assign dma_wr.req_addr = '0;
  assign dma_wr.req_len = '0;
  assign dma_wr.data_valid = 1'b0;
  assign dma_wr.data = '0;
  assign dma_wr.data_strb = '0;
  assign dma_wr.data_last = 1'b0;

  // Test state
  string dir;
  string case_name;
  int unsigned seed;
  int errors = 0;
  logic [127:0] cfg[CFG_VALUES];
  logic [63:0] words[$];
  bit frame[$];
  longint unsigned burst_start[$];
  int unsigned burst_words[$];
  bit start_at_release = 1'b0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 30) begin
      $display("FAIL: [%0d] %s", cycle, text);
    end
  endtask

  // Encoder read requests, for the start address of a failing burst
  always @(posedge clk) begin
    if (rst_n && enc_rd.req_valid && enc_rd.req_ready) begin
      burst_start.push_back(longint'(enc_rd.req_addr));
      burst_words.push_back(int'(enc_rd.req_len) + 1);
    end
  end

  function automatic string file_name(input string leaf);
    return {dir, "/", leaf};
  endfunction

  task automatic read_job(input int index);
    int fd;
    int count;
    logic [127:0] value;
    logic [63:0] word;
    int bit_value;

    fd = $fopen(file_name($sformatf("job_%0d_cfg.txt", index)), "r");
    if (fd == 0) begin
      $display("FAIL: cannot open the configuration of job %0d", index);
      $finish;
    end
    count = 0;
    while ($fscanf(
        fd, "%h", value
    ) == 1) begin
      if (count < CFG_VALUES) cfg[count] = value;
      count++;
    end
    $fclose(fd);
    if (count != CFG_VALUES) begin
      $display("FAIL: job %0d has %0d configuration values, expected %0d", index, count,
               CFG_VALUES);
      $finish;
    end

    words = {};
    fd = $fopen(file_name($sformatf("job_%0d_data.txt", index)), "r");
    while (fd != 0 && $fscanf(
        fd, "%h", word
    ) == 1) begin
      words.push_back(word);
    end
    if (fd != 0) $fclose(fd);

    frame = {};
    fd = $fopen(file_name($sformatf("job_%0d_frame.txt", index)), "r");
    while (fd != 0 && $fscanf(
        fd, "%d", bit_value
    ) == 1) begin
      frame.push_back(bit'(bit_value));
    end
    if (fd != 0) $fclose(fd);
    if (words.size() != int'(cfg[11]) || frame.size() != MARKER_LEN + int'(cfg[5])) begin
      $display("FAIL: job %0d has %0d data words and %0d frame bits", index, words.size(),
               frame.size());
      $finish;
    end
  endtask

  // Load the job fields, the data words and the marker
  task automatic set_up_job();
    int data_bits;
    slot_cfg_t slot_cfg;
    slot_derived_t slot_der;
    crc_cols_t crc_cols;
    slot_cfg = '0;
    slot_der = '0;
    slot_cfg.k = K_W'(cfg[0]);
    slot_cfg.punct_period = 4'(cfg[1]);
    slot_cfg.punct_mask = 16'(cfg[2]);
    slot_cfg.crc_len = crc_len_e'(cfg[3]);
    slot_cfg.crc_poly = CRC_MAX_W'(cfg[4]);
    slot_der.valid = 1'b1;
    slot_der.s_divides_n = 1'b1;
    slot_der.n = N_W'(cfg[5]);
    slot_der.enc_delta0 = N_W'(cfg[6]);
    slot_der.enc_dd = N_W'(cfg[7]);
    for (int c = 0; c < CRC_COLS; c++) crc_cols[c] = CRC_MAX_W'(cfg[18+c]);
    job.slot = '0;
    job.slot_cfg = slot_cfg;
    job.slot_der = slot_der;
    job.crc_cols = crc_cols;
    job.trellis_outer = trellis_t'(cfg[9]);
    job.trellis_inner = trellis_t'(cfg[10]);
    job.max_iter = '0;
    job.stop_mask = '0;
    job.out_addr = '0;
    job.in_addr = AXI_ADDR_W'(cfg[8]);
    job.frame = '0;
    marker = MARKER_LEN'(cfg[12]);
    foreach (words[i]) bus.mem.poke(AXI_ADDR_W'(cfg[8]) + 64'(8 * i), words[i]);

    // Fill the unused top of the last word, the encoder must ignore it
    data_bits = int'(cfg[0]) - 8 * int'(cfg[3]) - ((cfg[3] != 0) ? 8 : 0);
    if (data_bits % AXI_DATA_W != 0) begin
      bus.mem.poke(AXI_ADDR_W'(cfg[8]) + 64'(8 * (words.size() - 1)),
               words[$] | ({$urandom, $urandom} << (data_bits % AXI_DATA_W)));
    end
  endtask

  // Compare the bits of one received frame with the expected frame
  task automatic check_bits(input int unsigned index, input int unsigned count, input string what);
    int unsigned wrong = 0;
    int first = -1;
    for (int unsigned i = 0; i < count; i++) begin
      if (sink.frame_bit(index, i) != frame[i]) begin
        if (first < 0) first = int'(i);
        wrong++;
      end
    end
    if (wrong != 0) begin
      fail($sformatf(
           "%s: %0d of %0d bits differ from the model, first at bit %0d", what, wrong, count, first
           ));
    end
  endtask

  task automatic run_job(input int index, input int total);
    int event_kind;
    longint unsigned event_arg0;
    longint unsigned event_arg1;
    int expect_status;
    int unsigned gap;
    int unsigned frames_before;
    int unsigned bits_before;
    longint unsigned start_cycle;
    longint unsigned event_cycle;
    longint unsigned limit;
    int unsigned stop_bits;
    bit event_done;
    logic [AXI_ADDR_W-1:0] err_word_addr;
    logic [AXI_ADDR_W-1:0] expect_addr;
    string what;

    read_job(index);
    event_kind = int'(cfg[13]);
    event_arg0 = longint'(cfg[14]);
    event_arg1 = longint'(cfg[15]);
    expect_status = int'(cfg[16]);
    gap = int'(cfg[17]);
    what = $sformatf("job %0d", index);
    $display("[%0d] job %0d of %0d: K %0d P %0d mask 0x%0h CRC code %0d N %0d at 0x%0h, event %0d",
             cycle, index, total, cfg[0], cfg[1], cfg[2], cfg[3], cfg[5], cfg[8], event_kind);

    // Arm a read error on one data word
    err_word_addr = AXI_ADDR_W'(cfg[8]) + AXI_ADDR_W'(8 * event_arg0);
    if (event_kind == EV_BUS_ERR) begin
      bus.mem.inject_error(1'b0, err_word_addr, err_word_addr + 7, 2'(event_arg1), 1);
    end

    // Start in the first cycle after a reset, or after the gap
    set_up_job();
    burst_start = {};
    burst_words = {};
    if (start_at_release) begin
      start_at_release = 1'b0;
      rst_n <= 1'b1;
      job.start <= 1'b1;
      @(posedge clk);
      job.start <= 1'b0;
    end else begin
      repeat (gap) @(posedge clk);
      job.start <= 1'b1;
      @(posedge clk);
      job.start <= 1'b0;
    end
    start_cycle   = cycle;
    frames_before = sink.frames();
    bits_before   = sink.bits.size();

    // Change the marker input, the job must keep the one it started with
    marker <= ~marker;

    limit = start_cycle + 20 * (longint'(cfg[0]) + longint'(cfg[5])) + 5000;
    event_done = (event_kind == EV_NONE);
    event_cycle = 0;
    stop_bits = 0;

    // Look at the sink one step after the clock edge, so its update of that edge is seen
    while (!job.done) begin
      @(posedge clk);
      #1;
      if (cycle > limit) begin
        fail($sformatf("%s: no done after %0d cycles", what, cycle - start_cycle));
        $finish;
      end
      if (event_done) continue;

      case (event_kind)
        EV_ABORT_STREAM: begin
          if (sink.bits.size() >= bits_before + int'(event_arg0)) begin
            job.stop <= 1'b1;
            event_cycle = cycle;
            stop_bits   = sink.bits.size() - bits_before;
            event_done  = 1'b1;
          end
        end
        EV_ABORT_FILL: begin
          if (cycle >= start_cycle + event_arg0) begin
            job.stop <= 1'b1;
            event_cycle = cycle;
            event_done  = 1'b1;
          end
        end
        EV_PARITY: begin
          if (sink.bits.size() >= bits_before + PARITY_FLIP_BEATS) begin
            dut.u_ilv_ram.flip_bit(int'(event_arg0) / dut.ILV_WORD_W, int'(event_arg1));
            event_done = 1'b1;
          end
        end
        EV_RESET: begin
          if ((event_arg0 != 0 && sink.bits.size() >= bits_before + int'(event_arg0)) ||
              (event_arg0 == 0 && cycle >= start_cycle + event_arg1)) begin
            $display("[%0d] %s: reset after %0d beats", cycle, what,
                     sink.bits.size() - bits_before);
            rst_n <= 1'b0;
            repeat (3 + $urandom_range(4)) @(posedge clk);
            if (m_mod_tvalid || enc_rd.req_valid || bus.arvalid || job.done) begin
              fail($sformatf("%s: a port is active in reset", what));
            end
            sink.clear();
            bus.mem.clear_errors();
            if (index + 1 < total) begin
              start_at_release = 1'b1;
            end else begin
              rst_n <= 1'b1;
            end
            return;
          end
        end
        default: ;
      endcase
    end
    if (event_kind == EV_BUS_ERR) event_cycle = bus.mem.last_injected_cycle - bus.mem.cycle + cycle;

    // Completion fields
    if (int'(job.done_status) != expect_status) begin
      fail($sformatf("%s: status %0d, expected %0d", what, job.done_status, expect_status));
    end
    if (job.done_iters != '0 || job.done_corrected != '0) begin
      fail($sformatf("%s: iterations or corrected bits not 0", what));
    end
    if (bus.mem.ar_q.size() != 0) begin
      fail($sformatf("%s: done with %0d reads outstanding", what, bus.mem.ar_q.size()));
    end
    if (event_kind == EV_ABORT_STREAM || event_kind == EV_ABORT_FILL || event_kind == EV_BUS_ERR) begin
      if (cycle - event_cycle > longint'(RECOVERY_LIMIT)) begin
        fail($sformatf("%s: done %0d cycles after the event", what, cycle - event_cycle));
      end
    end

    // Frame at the modulator
    case (event_kind)
      EV_NONE: begin
        if (sink.frames() != frames_before + 1) begin
          fail($sformatf("%s: %0d frames received, expected 1", what, sink.frames() - frames_before
               ));
        end else if (sink.frame_length(frames_before) != frame.size()) begin
          fail($sformatf(
               "%s: frame of %0d bits, expected %0d",
               what,
               sink.frame_length(
                   frames_before
               ),
               frame.size()
               ));
        end else begin
          if (sink.frame_error[frames_before]) fail($sformatf("%s: frame ended with tuser", what));
          check_bits(frames_before, frame.size(), what);
        end
      end

      EV_ABORT_STREAM, EV_PARITY: begin
        if (sink.frames() != frames_before + 1) begin
          fail($sformatf("%s: %0d frames received, expected 1", what, sink.frames() - frames_before
               ));
        end else if (!sink.frame_error[frames_before]) begin
          fail($sformatf(
               "%s: frame of %0d bits ended without tuser", what, sink.frame_length(frames_before)
               ));
        end else begin
          check_bits(frames_before, sink.frame_length(frames_before) - 1, what);
          if (event_kind == EV_ABORT_STREAM && sink.frame_length(
                  frames_before
              ) > stop_bits + 2) begin
            fail($sformatf(
                 "%s: stop after %0d beats, frame ended after %0d",
                 what,
                 stop_bits,
                 sink.frame_length(
                     frames_before
                 )
                 ));
          end
        end
      end

      default: begin
        if (sink.bits.size() != bits_before) begin
          fail($sformatf("%s: %0d beats sent, expected none", what, sink.bits.size() - bits_before
               ));
        end
      end
    endcase

    // Error details
    if (event_kind == EV_BUS_ERR) begin
      expect_addr = '1;
      foreach (burst_start[i]) begin
        if (err_word_addr >= burst_start[i] && err_word_addr < burst_start[i] + 8 * burst_words[i]) begin
          expect_addr = AXI_ADDR_W'(burst_start[i]);
        end
      end
      if (job.done_err_addr != expect_addr || int'(job.done_err_resp) != int'(event_arg1)) begin
        fail($sformatf(
             "%s: error address 0x%0h response %0d, expected 0x%0h and %0d",
             what,
             job.done_err_addr,
             job.done_err_resp,
             expect_addr,
             event_arg1
             ));
      end
      bus.mem.clear_errors();
    end
    if (event_kind == EV_PARITY) begin
      expect_addr = AXI_ADDR_W'(int'(event_arg0) / dut.ILV_WORD_W);
      if (job.done_err_addr != expect_addr || job.done_err_mem != MEM_ENC_ILV) begin
        fail($sformatf(
             "%s: parity entry memory %0d address 0x%0h, expected %0d and 0x%0h",
             what,
             job.done_err_mem,
             job.done_err_addr,
             MEM_ENC_ILV,
             expect_addr
             ));
      end
    end

    @(posedge clk);
    job.stop <= 1'b0;
    $display("[%0d] %s: status %0d after %0d cycles, %0d beats", cycle, what, job.done_status,
             cycle - start_cycle, sink.bits.size() - bits_before);
  endtask

  initial begin
    int fd;
    int total;

    dir = out_folder();
    if (!$value$plusargs("case=%s", case_name)) begin
      $display("FAIL: no +case= name");
      $finish;
    end
    seed = plusarg_seed();
    void'($urandom(seed));

    // Make the model vectors of this case
    make_vectors({"dv/enc/enc_vectors.py --case ", case_name}, S, seed, dir);
    fd = open_vectors(file_name("jobs.txt"), total);
    $fclose(fd);

    // Idle job interface
    job.start = 1'b0;
    job.stop = 1'b0;
    marker = '0;
    set_up_job_idle();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int j = 0; j < total; j++) begin
      run_job(j, total);
    end
    repeat (20) @(posedge clk);

    if (bus.mem.errors != 0 || sink.errors != 0) begin
      fail($sformatf("bus models reported %0d memory and %0d stream errors", bus.mem.errors,
                     sink.errors));
    end
    if (errors == 0) begin
      $display("PASS: %0d encode jobs of case %s match the reference model", total, case_name);
    end else begin
      $display("FAIL: %0d errors in case %s", errors, case_name);
    end
    $finish;
  end

  task automatic set_up_job_idle();
    job.slot = '0;
    job.slot_cfg = '0;
    job.slot_der = '0;
    job.crc_cols = '0;
    job.trellis_outer = '0;
    job.trellis_inner = '0;
    job.max_iter = '0;
    job.stop_mask = '0;
    job.out_addr = '0;
    job.in_addr = '0;
    job.frame = '0;
  endtask

endmodule
