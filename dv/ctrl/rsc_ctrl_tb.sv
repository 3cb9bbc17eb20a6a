// Control-path testbench

module rsc_ctrl_tb #(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1
);
  import rsc_pkg::*;
  import rsc_tb_util_pkg::selected;

  localparam longint unsigned WATCHDOG_CYCLES = 1500000;
  localparam longint unsigned BOUND_CYCLES = 256;
  localparam int unsigned WAIT_CYCLES = 60000;
  localparam logic [63:0] SQ_BASE = 64'h0000_0001_0000_0000;
  localparam logic [63:0] CQ_BASE = 64'h0000_0001_0002_0000;
  localparam logic [63:0] OUT_BASE = 64'h0000_0000_8000_0000;
  localparam logic [63:0] IN_BASE = 64'h0000_0000_9000_0000;
  localparam int unsigned SQ_LOG2 = 5;
  localparam int unsigned CQ_LOG2 = 4;
  localparam logic [AXI_ID_W-1:0] ID_CPL_WR = AXI_ID_W'(2);
  localparam logic [AXI_ID_W-1:0] ID_DMA_WR = AXI_ID_W'(3);
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Clocks from the last descriptor beat to the start pulse, with the CRC matrix derived before it
  localparam longint unsigned DISPATCH_CLOCKS = 10;

  typedef struct {
    int unsigned index;
    logic [31:0] tag;
    status_e status;
    int unsigned iters;
    int unsigned corrected;
    bit sync_valid;
    logic [15:0] offset;
    bit inverted;
    bit flywheel;
  } expect_t;

  typedef struct {
    logic [3:0]  source;
    logic [7:0]  code;
    logic [15:0] index;
    logic [31:0] tag;
    logic [63:0] addr;
  } err_entry_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  string test_name;

  // Interfaces between the units
  rsc_cfg_if cfg ();
  rsc_job_ctl_if ctl ();
  rsc_llr_rd_if #(.S(S)) frames ();
  rsc_axi_rd_if desc_rd ();
  rsc_axi_rd_if enc_rd ();
  rsc_axi_wr_if cpl_wr ();
  rsc_axi_wr_if dma_wr ();
  rsc_job_if dec_job ();
  rsc_job_if enc_job ();

  rsc_job_engine u_engine (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .ctl    (ctl),
      .frames (frames),
      .desc_rd(desc_rd),
      .cpl_wr (cpl_wr),
      .dec    (dec_job),
      .enc    (enc_job)
  );

  rsc_tb_mgr_mem bus (
      .clk    (clk),
      .rst_n  (rst_n),
      .desc_rd(desc_rd),
      .enc_rd (enc_rd),
      .cpl_wr (cpl_wr),
      .dma_wr (dma_wr)
  );

  // The decoder stub only writes and the encoder stub only reads
  rsc_axi_rd_if unused_rd ();
  rsc_axi_wr_if unused_wr ();

  rsc_ctrl_stub_unit #(
      .ENCODER(1'b0)
  ) u_dec (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .job  (dec_job),
      .rd   (unused_rd),
      .wr   (dma_wr)
  );

  rsc_ctrl_stub_unit #(
      .ENCODER(1'b1)
  ) u_enc (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .job  (enc_job),
      .rd   (enc_rd),
      .wr   (unused_wr)
  );

  assign unused_rd.req_ready  = 1'b0;
  assign unused_rd.data_valid = 1'b0;
  assign unused_rd.data       = '0;
  assign unused_rd.data_last  = 1'b0;
  assign unused_rd.data_err   = 1'b0;
  assign unused_rd.data_resp  = AXI_RESP_OKAY;
  assign unused_wr.req_ready  = 1'b0;
  assign unused_wr.data_ready = 1'b0;
  assign unused_wr.rsp_valid  = 1'b0;
  assign unused_wr.rsp_err    = 1'b0;
  assign unused_wr.rsp_resp   = AXI_RESP_OKAY;
  assign unused_wr.rsp_okay_handshake = 1'b0;

  // Clock, cycle count and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle);
    end
  end

  // Register file model, the slot named by the engine is selected within the clock
  slot_cfg_t [NUM_SLOTS-1:0] slot_cfg_q;
  slot_derived_t [NUM_SLOTS-1:0] slot_der_q;
  logic [NUM_SLOTS-1:0] slot_committed_q;

  assign cfg.slot_committed = slot_committed_q[cfg.sel_slot];
  assign cfg.slot_cfg = slot_cfg_q[cfg.sel_slot];
  assign cfg.slot_der = slot_der_q[cfg.sel_slot];

  // Firmware model

  int unsigned sq_tail;
  int unsigned cq_head;
  int unsigned posted;
  bit auto_reap;
  expect_t expected[$];
  err_entry_t err_log[$];
  frame_rec_t frame_q[$];
  logic [GEN_W-1:0] generation[NUM_SLOTS];

  // Frame record queue of the store, the head is presented one clock after it is queued
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_q.delete();
      frames.rec_valid <= 1'b0;
      frames.rec <= '0;
    end else begin
      if (frames.rec_pop) begin
        if (frame_q.size() == 0 || !frames.rec_valid) begin
          $display("FAIL %s: frame record popped from an empty queue", test_name);
          errors++;
        end else begin
          void'(frame_q.pop_front());
        end
      end
      frames.rec_valid <= (frame_q.size() != 0);
      frames.rec <= (frame_q.size() != 0) ? frame_q[0] : '0;
    end
  end

  assign frames.rd_valid = 1'b0;
  assign frames.rd_llr = '0;
  assign frames.rd_parity_err = 1'b0;
  assign frames.rd_err_bank = '0;

  // Reap completions and check each against its expectation
  always @(posedge clk) begin
    if (rst_n && ctl.cpl_event) begin
      check_completion(int'(ctl.cq_tail));
      if (auto_reap) cq_head = (cq_head + 1) % (1 << CQ_LOG2);
    end
    ctl.cq_head <= 16'(cq_head);
  end

  // Capture error log entries
  always @(posedge clk) begin
    if (rst_n && ctl.err_valid) begin
      err_log.push_back('{ctl.err_source, ctl.err_code, ctl.err_sq_index, ctl.err_tag, ctl.err_addr
                        });
    end
  end

  task automatic reset_registers();
    cfg.enable <= 1'b0;
    ctl.sq_base <= SQ_BASE;
    ctl.sq_log2_size <= 4'(SQ_LOG2);
    ctl.sq_tail <= '0;
    ctl.cq_base <= CQ_BASE;
    ctl.cq_log2_size <= 4'(CQ_LOG2);
    ctl.abort_req <= 1'b0;
    ctl.abort_index <= '0;
    ctl.halt_clear <= 1'b0;
    sq_tail = 0;
    cq_head = 0;
  endtask

  // Four committed, valid slots and valid tables
  task automatic setup_slots();
    for (int n = 0; n < NUM_SLOTS; n++) begin
      slot_cfg_t slot_cfg;
      slot_derived_t slot_der;
      slot_cfg = '0;
      slot_cfg.k = K_W'(1024 * (n + 1));
      slot_cfg.punct_period = 4'd1;
      slot_cfg.punct_mask = 16'h3;
      slot_cfg.crc_len = CRC_16;
      slot_cfg.crc_poly = 32'h1021;
      slot_der = '0;
      slot_der.valid = 1'b1;
      slot_der.s_divides_n = 1'b1;
      generation[n] = GEN_W'(8'h10 * n + 1);
      slot_der.generation = generation[n];
      slot_der.n = N_W'(2 * (1024 * (n + 1) + 4));
      slot_cfg_q[n] <= slot_cfg;
      slot_der_q[n] <= slot_der;
    end
    slot_committed_q <= '1;
    cfg.trellis_outer <= '0;
    cfg.trellis_inner <= '0;
    cfg.trellis_outer.valid <= 1'b1;
    cfg.trellis_inner.valid <= 1'b1;
    cfg.trellis_outer.nu <= NU_W'(2);
    cfg.trellis_inner.nu <= NU_W'(3);
  endtask

  task automatic set_stubs();
    u_dec.duration = 30;
    u_dec.bursts = 2;
    u_dec.burst_beats = 16;
    u_dec.status = ST_OK;
    u_dec.iters = 5;
    u_dec.corrected = 17;
    u_dec.parity_at = 0;
    u_enc.duration = 20;
    u_enc.bursts = 2;
    u_enc.burst_beats = 16;
    u_enc.status = ST_OK;
    u_enc.iters = 0;
    u_enc.corrected = 0;
    u_enc.parity_at = 0;
    bus.mem.read_latency = 40;
    bus.mem.write_latency = 40;
    bus.mem.clear_errors();
  endtask

  // Reset everything and bring the rings up empty
  task automatic fresh_start();
    rst_n <= 1'b0;
    reset_registers();
    setup_slots();
    set_stubs();
    expected.delete();
    err_log.delete();
    auto_reap = 1'b1;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    cfg.enable <= 1'b1;
    @(posedge clk);
  endtask

  // Write one descriptor at the tail and advance SQ_TAIL
  task automatic post(logic [7:0] opcode, int unsigned slot, int unsigned max_iter,
                      logic [1:0] stop_mask, logic [31:0] tag, logic [63:0] out_addr,
                      logic [63:0] in_addr);
    logic [63:0] word0;
    logic [63:0] addr;
    word0 = {tag, 6'd0, stop_mask, 3'd0, 5'(max_iter), 6'd0, 2'(slot), opcode};
    addr  = SQ_BASE + 64'(sq_tail * 32);
    bus.mem.poke(addr, word0);
    bus.mem.poke(addr + 8, out_addr);
    bus.mem.poke(addr + 16, in_addr);
    bus.mem.poke(addr + 24, 64'h0);
    sq_tail = (sq_tail + 1) % (1 << SQ_LOG2);
    posted++;
    ctl.sq_tail <= 16'(sq_tail);
  endtask

  // Expectation for the job at the given submission index
  task automatic expect_job(int unsigned index, logic [31:0] tag, status_e status, bit ran,
                            bit encoder, frame_rec_t frame);
    expect_t e;
    e.index = index;
    e.tag = tag;
    e.status = status;
    e.iters = (ran && !encoder) ? u_dec.iters : 0;
    e.corrected = (ran && !encoder) ? u_dec.corrected : 0;
    e.sync_valid = ran && !encoder;
    e.offset = e.sync_valid ? frame.slip : '0;
    e.inverted = e.sync_valid && frame.inverted;
    e.flywheel = e.sync_valid && frame.flywheel;
    expected.push_back(e);
  endtask

  function automatic frame_rec_t make_frame(int unsigned slot, logic [GEN_W-1:0] gen,
                                            int signed slip, bit inverted, bit flywheel);
    frame_rec_t f;
    f = '0;
    f.slot = SLOT_W'(slot);
    f.generation = gen;
    f.slip = 16'(slip);
    f.inverted = inverted;
    f.flywheel = flywheel;
    return f;
  endfunction

  function automatic frame_rec_t loss_record();
    frame_rec_t f;
    f = '0;
    f.loss = 1'b1;
    return f;
  endfunction

  // Data buffers of the job at a submission index
  function automatic logic [63:0] out_buffer(int unsigned index);
    return OUT_BASE + 64'(index * 4096);
  endfunction

  function automatic logic [63:0] in_buffer(int unsigned index);
    return IN_BASE + 64'(index * 4096);
  endfunction

  // Post a DECODE with its frame and the outcome the specification gives
  task automatic decode_job(int unsigned slot, logic [31:0] tag, status_e status, bit ran);
    frame_rec_t  f;
    int unsigned index;
    f = make_frame(slot, generation[slot], int'(tag % 7) - 3, tag[0], tag[1]);
    index = sq_tail;
    frame_q.push_back(f);
    expect_job(index, tag, status, ran, 1'b0, f);
    post(OP_DECODE, slot, 8, 2'b11, tag, out_buffer(index), 64'h0);
  endtask

  task automatic encode_job(int unsigned slot, logic [31:0] tag, status_e status, bit ran);
    int unsigned index;
    index = sq_tail;
    expect_job(index, tag, status, ran, 1'b1, '0);
    post(OP_ENCODE, slot, 0, 2'b00, tag, 64'h0, in_buffer(index));
  endtask

  function automatic void check_completion(int unsigned entry);
    logic [63:0] word0;
    logic [63:0] word1;
    completion_t c;
    expect_t e;
    word0 = bus.mem.peek(CQ_BASE + 64'(entry * 16));
    word1 = bus.mem.peek(CQ_BASE + 64'(entry * 16 + 8));
    c = {word1, word0};
    if (expected.size() == 0) begin
      $display("FAIL %s: completion for index %0d without a posted job", test_name, c.sq_index);
      errors++;
      return;
    end
    e = expected.pop_front();
    if (c.sq_index != 16'(e.index) || c.tag != e.tag || c.status != e.status ||
        c.iters_used != 5'(e.iters) || c.corrected_bits != e.corrected ||
        c.sync_valid != e.sync_valid || c.sync_offset != e.offset ||
        c.inverted != e.inverted || c.flywheel != e.flywheel || c.reserved0 != '0 ||
        c.reserved1 != '0) begin
      $display(
          "FAIL %s: entry %0d index %0d tag %h status %0d iters %0d corrected %0d sync %0d/%0d/%0d/%0d",
          test_name, entry, c.sq_index, c.tag, c.status, c.iters_used, c.corrected_bits,
          c.sync_valid, c.sync_offset, c.inverted, c.flywheel);
      $display(
          "FAIL %s: expected index %0d tag %h status %0d iters %0d corrected %0d sync %0d/%0d/%0d/%0d",
          test_name, e.index, e.tag, e.status, e.iters, e.corrected, e.sync_valid, e.offset,
          e.inverted, e.flywheel);
      errors++;
    end else begin
      $display("[%0d] %s: completion index %0d status code %0d", cycle, test_name, c.sq_index,
               c.status);
    end
  endfunction

  // Wait until every expected completion has arrived and the engine is idle
  task automatic wait_done(int unsigned limit = WAIT_CYCLES);
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || cfg.job_active || int'(ctl.sq_head) != sq_tail) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() != 0) begin
      $display("FAIL %s: %0d completions missing after %0d cycles", test_name, expected.size(),
               waited);
      errors++;
      expected.delete();
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic abort(int unsigned index);
    ctl.abort_index <= 16'(index);
    ctl.abort_req   <= 1'b1;
    @(posedge clk);
    ctl.abort_req <= 1'b0;
  endtask

  task automatic halt_clear();
    ctl.halt_clear <= 1'b1;
    @(posedge clk);
    ctl.halt_clear <= 1'b0;
  endtask

  task automatic check_err(string what, logic [3:0] source, logic [7:0] code, int unsigned index,
                           logic [31:0] tag, logic [63:0] addr);
    err_entry_t entry;
    if (err_log.size() == 0) begin
      $display("FAIL %s: no error log entry for %s", test_name, what);
      errors++;
      return;
    end
    entry = err_log.pop_front();
    if (entry.source != source || entry.code != code || entry.index != 16'(index) ||
        entry.tag != tag || entry.addr != addr) begin
      $display("FAIL %s: %s log entry %0d/%h/%0d/%h/%h, expected %0d/%h/%0d/%h/%h", test_name,
               what, entry.source, entry.code, entry.index, entry.tag, entry.addr, source, code,
               index, tag, addr);
      errors++;
    end
  endtask

  // Post a descriptor that fails a check, then check its completion and log entry
  task automatic bad_descriptor(string what, logic [7:0] code, logic [7:0] opcode,
                                int unsigned slot, int unsigned max_iter, logic [31:0] tag,
                                logic [63:0] out_addr = OUT_BASE, logic [63:0] in_addr = 64'h0);
    int unsigned index;
    index = sq_tail;
    expect_job(index, tag, ST_DESC_ERR, 1'b0, opcode == OP_ENCODE, '0);
    post(opcode, slot, max_iter, 2'b00, tag, out_addr, in_addr);
    wait_done();
    check_err(what, ERR_SRC_DESC, code, index, tag, SQ_BASE + 64'(index * 32));
  endtask

  task automatic check_no_err(string what);
    if (err_log.size() != 0) begin
      $display("FAIL %s: %0d unexpected error log entries after %s (first source %0d code %h)",
               test_name, err_log.size(), what, err_log[0].source, err_log[0].code);
      errors++;
      err_log.delete();
    end
  endtask

  function automatic void fail_if(bit failed, string what);
    if (failed) begin
      $display("FAIL %s: %s", test_name, what);
      errors++;
    end
  endfunction

  // Bus and ordering monitors

  int unsigned dma_outstanding;
  logic [63:0] cpl_addr_last;
  bit cpl_failed_last;
  int unsigned cpl_requests;
  longint unsigned bus_err_cycle;
  longint unsigned abort_cycle;
  longint unsigned ready_cycle;
  longint unsigned bound_worst;
  longint unsigned fetch_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_outstanding = 0;
      cpl_failed_last = 1'b0;
    end else begin
      // Data writes outstanding on the bus
      if (bus.awvalid && bus.awready && bus.awid == ID_DMA_WR) dma_outstanding++;
      if (bus.bvalid && bus.bready && bus.bid == ID_DMA_WR) dma_outstanding--;

      // A completion write never passes a data write of its job
      if (bus.awvalid && bus.awready && bus.awid == ID_CPL_WR && dma_outstanding != 0) begin
        $display("FAIL %s: completion write with %0d data writes outstanding", test_name,
                 dma_outstanding);
        errors++;
      end

      // A failed completion write is retried at the same entry before anything else
      if (cpl_wr.req_valid && cpl_wr.req_ready) begin
        cpl_requests++;
        fail_if(cpl_failed_last && cpl_wr.req_addr != cpl_addr_last,
                $sformatf("completion write to %h before the failed entry %h",
                          cpl_wr.req_addr, cpl_addr_last));
        cpl_addr_last = cpl_wr.req_addr;
      end
      if (cpl_wr.rsp_valid) cpl_failed_last = cpl_wr.rsp_err;

      // Error responses and aborts start the recovery clock
      if ((bus.rvalid && bus.rready && bus.rresp != 2'b00) ||
          (bus.bvalid && bus.bready && bus.bresp != 2'b00)) begin
        if (bus_err_cycle == 0) bus_err_cycle = cycle;
      end
      if (ctl.abort_req) abort_cycle = cycle;
      if (desc_rd.req_valid && desc_rd.req_ready) fetch_cycle = cycle;
      if (ctl.cpl_event) ready_cycle = cycle + 1;
    end
  end

  // CRC matrix of a job from the long division of x^(L + 63 - k) by x^L + POLY
  function automatic crc_cols_t reference_cols(crc_len_e crc_len, logic [31:0] poly);
    crc_cols_t cols;
    int length;
    logic [127:0] divisor;
    logic [127:0] value;
    cols = '0;
    case (crc_len)
      CRC_16:  length = 16;
      CRC_24:  length = 24;
      CRC_32:  length = 32;
      default: length = 0;
    endcase
    if (length == 0) return cols;
    divisor = (128'(1) << length) | 128'(poly & 32'((64'(1) << length) - 1));
    for (int k = 0; k < CRC_COLS; k++) begin
      value = 128'(1) << (length + CRC_COLS - 1 - k);
      for (int b = 127; b >= length; b--) begin
        if (value[b]) value = value ^ (divisor << (b - length));
      end
      cols[k] = value[31:0];
    end
    return cols;
  endfunction

  typedef struct {
    crc_len_e crc_len;
    logic [31:0] poly;
    bit encoder;
  } crc_expect_t;

  // Matrices expected at the start pulses, in order, while crc_watch is set
  bit crc_watch;
  crc_expect_t crc_expect[$];
  longint unsigned last_beat_cycle;
  longint unsigned start_cycle;
  longint unsigned cpl_req_cycle;
  int unsigned crc_checked;

  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_rd.data_valid && desc_rd.data_ready && desc_rd.data_last) last_beat_cycle = cycle;
      if (cpl_wr.req_valid && cpl_wr.req_ready) cpl_req_cycle = cycle;

      // No start pulse before the derivation of its own job is complete
      if (dec_job.start || enc_job.start) begin
        start_cycle = cycle;
        fail_if(cycle < last_beat_cycle + DISPATCH_CLOCKS,
                $sformatf("start %0d clocks after the last descriptor beat, at least %0d",
                          cycle - last_beat_cycle, DISPATCH_CLOCKS));
        fail_if(enc_job.start && cycle != last_beat_cycle + DISPATCH_CLOCKS,
                $sformatf("ENCODE start %0d clocks after the last descriptor beat, expected %0d",
                          cycle - last_beat_cycle, DISPATCH_CLOCKS));
      end

      // Matrix at the start pulse against the independent derivation
      if (crc_watch && (dec_job.start || enc_job.start)) begin
        crc_expect_t e;
        crc_cols_t   got;
        crc_cols_t   expected;
        got = enc_job.start ? enc_job.crc_cols : dec_job.crc_cols;
        if (crc_expect.size() == 0) begin
          $display("FAIL %s: start pulse without an expected CRC matrix", test_name);
          errors++;
        end else begin
          e = crc_expect.pop_front();
          crc_checked++;
          fail_if(e.encoder != enc_job.start,
                  $sformatf("start pulse to the %s, expected the %s",
                            enc_job.start ? "encoder" : "decoder",
                            e.encoder ? "encoder" : "decoder"));
          // Derive once, because Verilator inlines the derivation at every call and unrolls the loop below
          expected = reference_cols(e.crc_len, e.poly);
          if (got != expected) begin
            for (int k = CRC_COLS - 1; k >= 0; k--) begin
              if (got[k] != expected[k]) begin
                $display("FAIL %s: CRC length code %0d poly %h column %0d is %h, expected %h",
                         test_name, e.crc_len, e.poly, k, got[k], expected[k]);
                break;
              end
            end
            errors++;
          end
        end
      end
    end
  end

  // Check the cycles from a stop cause to completion written and ready
  task automatic check_bound(string what, longint unsigned cause);
    longint unsigned took;
    if (cause == 0 || ready_cycle <= cause) begin
      $display("FAIL %s: %s bound not measurable (cause %0d, ready %0d)", test_name, what, cause,
               ready_cycle);
      errors++;
      return;
    end
    took = ready_cycle - cause;
    if (took > bound_worst) bound_worst = took;
    if (took > BOUND_CYCLES) begin
      $display("FAIL %s: %s took %0d cycles to completion and ready, bound %0d", test_name, what,
               took, BOUND_CYCLES);
      errors++;
    end else begin
      $display("[%0d] %s: %s recovered in %0d cycles", cycle, test_name, what, took);
    end
  endtask

  // Run a job whose burst at addr takes an error response, and check the recovery bound
  task automatic data_error_job(string what, bit encoder, int unsigned slot, logic [31:0] tag,
                                logic [63:0] addr, logic [1:0] resp,
                                int unsigned limit = WAIT_CYCLES);
    bus.mem.inject_error(!encoder, addr, addr + 127, resp, 1);
    if (encoder) encode_job(slot, tag, ST_BUS_ERR, 1'b1);
    else decode_job(slot, tag, ST_BUS_ERR, 1'b1);
    bus_err_cycle = 0;
    wait_done(limit);
    check_bound(what, bus_err_cycle);
    bus.mem.clear_errors();
  endtask

  // Tests

  task automatic test_basic();
    test_name = "basic";
    $display("[%0d] %s: one DECODE, one ENCODE, then back-to-back jobs", cycle, test_name);
    decode_job(1, 32'hd0000001, ST_OK, 1'b1);
    wait_done();
    encode_job(2, 32'he0000002, ST_OK, 1'b1);
    wait_done();
    for (int unsigned j = 0; j < 12; j++) begin
      if (j % 3 == 2) encode_job(j % NUM_SLOTS, 32'hb000_0000 + j, ST_OK, 1'b1);
      else decode_job(j % NUM_SLOTS, 32'hb000_0000 + j, ST_OK, 1'b1);
    end
    wait_done();

    // Unit statuses pass through
    u_dec.status = ST_CRC_FAIL;
    decode_job(0, 32'hc0000001, ST_CRC_FAIL, 1'b1);
    wait_done();
    u_dec.status = ST_OK;
    check_no_err("basic jobs");
  endtask

  task automatic test_desc_checks();
    int unsigned   index;
    slot_derived_t der;
    test_name = "desc_checks";
    $display("[%0d] %s: every descriptor check", cycle, test_name);

    // Unknown opcodes
    for (int unsigned i = 0; i < 4; i++) begin
      logic [7:0] op;
      op = (i == 0) ? 8'h00 : (i == 1) ? 8'h03 : (i == 2) ? 8'h81 : 8'hff;
      bad_descriptor("opcode", DESC_OPCODE, op, 0, 8, 32'h0de50000 + i);
    end

    // Slot not committed
    slot_committed_q[2] <= 1'b0;
    bad_descriptor("uncommitted slot", DESC_SLOT, OP_DECODE, 2, 8, 32'h5107);
    slot_committed_q[2] <= 1'b1;

    // Slot invalid
    der = slot_der_q[3];
    der.valid = 1'b0;
    slot_der_q[3] <= der;
    bad_descriptor("invalid slot", DESC_SLOT, OP_ENCODE, 3, 0, 32'h5108, 64'h0, in_buffer(sq_tail));
    der.valid = 1'b1;

    // S does not divide N, for DECODE and ENCODE
    der.s_divides_n = 1'b0;
    slot_der_q[3] <= der;
    @(posedge clk);
    bad_descriptor("S divides N", DESC_S_DIVIDES_N, OP_DECODE, 3, 8, 32'h5d1);
    bad_descriptor("S divides N encode", DESC_S_DIVIDES_N, OP_ENCODE, 3, 0, 32'h5d2, 64'h0,
                   in_buffer(sq_tail));
    der.s_divides_n = 1'b1;
    slot_der_q[3] <= der;

    // Iteration limit, checked for DECODE only
    for (int unsigned i = 0; i < 3; i++) begin
      int unsigned limit;
      limit = (i == 0) ? 0 : (i == 1) ? 17 : 31;
      bad_descriptor("max_iter", DESC_MAX_ITER, OP_DECODE, 1, limit, 32'h17e0 + i);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      frame_rec_t  f;
      int unsigned limit;
      limit = (i == 0) ? 1 : 16;
      f = make_frame(1, generation[1], 2, 1'b0, 1'b1);
      frame_q.push_back(f);
      index = sq_tail;
      expect_job(index, 32'h17f0 + i, ST_OK, 1'b1, 1'b0, f);
      post(OP_DECODE, 1, limit, 2'b01, 32'h17f0 + i, OUT_BASE, 64'h0);
      wait_done();
      fail_if(u_dec.start_max_iter != ITER_W'(limit),
              $sformatf("max_iter %0d dispatched as %0d", limit, u_dec.start_max_iter));
    end
    encode_job(1, 32'h17f8, ST_OK, 1'b1);
    wait_done();

    // Invalid trellis tables
    cfg.trellis_outer.valid <= 1'b0;
    bad_descriptor("outer trellis", DESC_OUTER_TRELLIS, OP_ENCODE, 0, 0, 32'h7e11, 64'h0,
                   in_buffer(sq_tail));
    cfg.trellis_outer.valid <= 1'b1;
    cfg.trellis_inner.valid <= 1'b0;
    bad_descriptor("inner trellis", DESC_INNER_TRELLIS, OP_DECODE, 0, 8, 32'h7e12);
    cfg.trellis_inner.valid <= 1'b1;

    // Unaligned addresses, both words are checked
    for (int unsigned i = 0; i < 3; i++) begin
      logic [63:0] offset;
      offset = 64'((i == 0) ? 1 : (i == 1) ? 2 : 4);
      bad_descriptor("out_addr", DESC_ALIGNMENT, OP_DECODE, 0, 8, 32'hA100 + i, OUT_BASE + offset);
      bad_descriptor("in_addr", DESC_ALIGNMENT, OP_ENCODE, 0, 0, 32'hA200 + i, 64'h0,
                     IN_BASE + offset);
    end

    // The first failing check in log order is reported
    cfg.trellis_inner.valid <= 1'b0;
    bad_descriptor("first check", DESC_MAX_ITER, OP_DECODE, 0, 0, 32'hF1, OUT_BASE + 1);
    cfg.trellis_inner.valid <= 1'b1;

    // Frame slot and generation mismatch release the frame, the next frame decodes
    begin
      frame_rec_t f;
      f = make_frame(2, generation[1], 0, 1'b0, 1'b0);
      frame_q.push_back(f);
      bad_descriptor("frame slot", DESC_FRAME, OP_DECODE, 1, 8, 32'hF2A);
      f = make_frame(1, generation[1] + 1, 0, 1'b0, 1'b0);
      frame_q.push_back(f);
      bad_descriptor("frame generation", DESC_FRAME, OP_DECODE, 1, 8, 32'hF2B);
      fail_if(frame_q.size() != 0, "mismatched frames not released");
      decode_job(1, 32'hF2C, ST_OK, 1'b1);
      wait_done();
    end

    // A loss record gives SYNC_LOST and is consumed, the next frame decodes
    frame_q.push_back(loss_record());
    index = sq_tail;
    expect_job(index, 32'h5105, ST_SYNC_LOST, 1'b0, 1'b0, '0);
    post(OP_DECODE, 0, 8, 2'b00, 32'h5105, OUT_BASE, 64'h0);
    wait_done();
    decode_job(0, 32'h5106, ST_OK, 1'b1);
    wait_done();

    // A DESC_ERR job touches no frame
    frame_q.push_back(make_frame(0, generation[0], 1, 1'b1, 1'b0));
    bad_descriptor("opcode with frame", DESC_OPCODE, 8'h07, 0, 8, 32'hF3);
    fail_if(frame_q.size() != 1, "DESC_ERR job consumed a frame");
    index = sq_tail;
    expect_job(index, 32'hF4, ST_OK, 1'b1, 1'b0, frame_q[0]);
    post(OP_DECODE, 0, 8, 2'b00, 32'hF4, OUT_BASE, 64'h0);
    wait_done();
    check_no_err("descriptor checks");
  endtask

  // The slot copy is latched at the check, later commits do not reach the job
  task automatic test_slot_latch();
    slot_cfg_t original;
    slot_derived_t der;
    test_name = "slot_latch";
    $display("[%0d] %s: commit during a job", cycle, test_name);
    u_dec.duration = 400;
    original = slot_cfg_q[1];
    decode_job(1, 32'h1a7c, ST_OK, 1'b1);
    wait (u_dec.starts != 0 && dec_job.start);
    @(posedge clk);
    der = slot_der_q[1];
    der.generation = der.generation + 1;
    slot_der_q[1]   <= der;
    slot_cfg_q[1].k <= original.k + 1;
    repeat (50) @(posedge clk);
    fail_if(dec_job.slot_cfg != original || dec_job.slot_der.generation != generation[1],
            "job fields changed after a commit");
    wait_done();
    generation[1] = der.generation;
    slot_cfg_q[1] <= original;
    u_dec.duration = 30;

    // A commit between capture and check gives DESC_ERR and releases the frame
    frame_q.push_back(make_frame(1, generation[1] - 1, 0, 1'b0, 1'b0));
    bad_descriptor("commit before check", DESC_FRAME, OP_DECODE, 1, 8, 32'h1a7d);
    decode_job(1, 32'h1a7e, ST_OK, 1'b1);
    wait_done();
    check_no_err("slot latch");
  endtask

  task automatic test_cq_full();
    int unsigned first;
    int unsigned writes_before;
    test_name = "cq_full";
    $display("[%0d] %s: completion ring full", cycle, test_name);
    auto_reap = 1'b0;
    first = sq_tail;

    // Fill the ring, which holds one entry less than its size
    for (int unsigned j = 0; j < (1 << CQ_LOG2) + 3; j++) begin
      decode_job(j % NUM_SLOTS, 32'hCF00 + j, ST_OK, 1'b1);
    end
    repeat (8000) @(posedge clk);
    fail_if(expected.size() != 4,
            $sformatf("%0d jobs pending with the ring full, expected 4", expected.size()));
    fail_if(cfg.job_active || int'(ctl.sq_head) != (first + (1 << CQ_LOG2) - 1) % (1 << SQ_LOG2),
            $sformatf("fetch went on with the ring full (SQ_HEAD %0d)", ctl.sq_head));
    writes_before = cpl_requests;
    repeat (500) @(posedge clk);
    fail_if(cpl_requests != writes_before, "completion written into a full ring");

    // Free two entries, two more jobs complete
    cq_head = (cq_head + 2) % (1 << CQ_LOG2);
    repeat (3000) @(posedge clk);
    fail_if(expected.size() != 2,
            $sformatf("%0d jobs pending after two entries were freed, expected 2",
                      expected.size()));

    // Free the whole ring and reap as completions arrive
    cq_head   = int'(ctl.cq_tail);

    auto_reap = 1'b1;
    wait_done();
    check_no_err("completion ring full");
  endtask

  task automatic test_abort();
    int unsigned index;
    int unsigned starts;
    frame_rec_t  f;
    test_name = "abort";
    $display("[%0d] %s: abort cases", cycle, test_name);

    // Abort mid-job while data writes are in flight
    u_dec.duration = 300;
    u_dec.bursts = 8;
    index = sq_tail;
    decode_job(0, 32'hAB01, ST_ABORTED, 1'b1);
    wait (u_dec.starts != 0 && dma_wr.req_valid);
    repeat (20) @(posedge clk);
    abort(index);
    wait_done();
    check_bound("abort during data writes", abort_cycle);

    // Abort in the busy phase
    index = sq_tail;
    decode_job(1, 32'hAB02, ST_ABORTED, 1'b1);
    wait (dec_job.start);
    repeat (100) @(posedge clk);
    abort(index);
    wait_done();
    check_bound("abort while busy", abort_cycle);

    // Abort of an ENCODE job
    index = sq_tail;
    u_enc.duration = 300;
    encode_job(1, 32'hAB03, ST_ABORTED, 1'b1);
    wait (enc_job.start);
    repeat (50) @(posedge clk);
    abort(index);
    wait_done();
    check_bound("abort of an encode", abort_cycle);
    u_enc.duration = 20;

    // Abort while waiting for a frame leaves the frame for the next job
    index = sq_tail;
    expect_job(index, 32'hAB04, ST_ABORTED, 1'b0, 1'b0, '0);
    post(OP_DECODE, 0, 8, 2'b00, 32'hAB04, OUT_BASE, 64'h0);
    repeat (300) @(posedge clk);
    abort(index);
    wait_done();
    check_bound("abort while waiting for a frame", abort_cycle);
    decode_job(0, 32'hAB05, ST_OK, 1'b1);
    wait_done();

    // Abort naming another index has no effect
    u_dec.duration = 200;
    u_dec.bursts = 2;
    index = sq_tail;
    decode_job(2, 32'hAB06, ST_OK, 1'b1);
    wait (dec_job.start);
    abort((index + 1) % (1 << SQ_LOG2));
    abort((index + 5) % (1 << SQ_LOG2));
    wait_done();

    // Abort during the completion write has no effect
    index = sq_tail;
    decode_job(2, 32'hAB07, ST_OK, 1'b1);
    wait (cpl_wr.req_valid);
    abort(index);
    wait_done();
    index = sq_tail;
    decode_job(2, 32'hAB08, ST_OK, 1'b1);
    wait (cpl_wr.data_valid);
    @(posedge clk);
    abort(index);
    wait_done();

    // A late abort naming the previous job does not touch the next one
    index  = sq_tail;
    starts = u_dec.starts;
    decode_job(3, 32'hAB09, ST_OK, 1'b1);
    decode_job(3, 32'hAB0A, ST_OK, 1'b1);
    wait (u_dec.starts == starts + 2);
    repeat (5) @(posedge clk);
    abort(index);
    wait_done();

    // An abort with no job in flight has no effect
    abort(sq_tail);
    decode_job(3, 32'hAB0B, ST_OK, 1'b1);
    wait_done();

    // A descriptor error wins over an abort during the fetch
    index = sq_tail;
    expect_job(index, 32'hAB0C, ST_DESC_ERR, 1'b0, 1'b0, '0);
    post(8'h55, 0, 8, 2'b00, 32'hAB0C, OUT_BASE, 64'h0);
    wait (desc_rd.req_valid);
    abort(index);
    wait_done();
    void'(err_log.pop_front());
    u_dec.duration = 30;
    check_no_err("aborts");
  endtask

  // AXI error responses on each transfer kind
  task automatic test_bus_errors(logic [1:0] resp);
    int unsigned index;
    logic [63:0] addr;
    string kind;
    kind = (resp == RESP_SLVERR) ? "SLVERR" : "DECERR";
    test_name = (resp == RESP_SLVERR) ? "bus_slverr" : "bus_decerr";
    $display("[%0d] %s: %s on every transfer kind", cycle, test_name, kind);

    // Descriptor fetch, tag 0
    index = sq_tail;
    addr  = SQ_BASE + 64'(index * 32);
    bus.mem.inject_error(1'b0, addr, addr + 31, resp, 1);
    expect_job(index, 32'h0, ST_BUS_ERR, 1'b0, 1'b0, '0);
    post(OP_DECODE, 0, 8, 2'b00, 32'hBE01, OUT_BASE, 64'h0);
    bus_err_cycle = 0;
    wait_done();
    check_bound({kind, " on a descriptor fetch"}, bus_err_cycle);
    check_err("descriptor fetch", ERR_SRC_BUS, {2'b00, XFER_DESC_READ, 2'b00, resp}, index, 32'h0,
              addr);
    bus.mem.clear_errors();
    if (frame_q.size() != 0) begin
      $display("FAIL %s: descriptor fetch error consumed a frame", test_name);
      errors++;
      frame_q.delete();
    end

    // Data read of an ENCODE job, second burst
    index = sq_tail;
    u_enc.bursts = 6;
    addr = in_buffer(index) + 64'(16 * 8);
    data_error_job({kind, " on a data read"}, 1'b1, 1, 32'hBE02, addr, resp);
    check_err("data read", ERR_SRC_BUS, {2'b00, XFER_DATA_READ, 2'b00, resp}, index, 32'hBE02,
              addr);
    u_enc.bursts = 2;

    // Data write of a DECODE job, third burst
    index = sq_tail;
    u_dec.bursts = 8;
    addr = out_buffer(index) + 64'(32 * 8);
    data_error_job({kind, " on a data write"}, 1'b0, 2, 32'hBE03, addr, resp);
    check_err("data write", ERR_SRC_BUS, {2'b00, XFER_DATA_WRITE, 2'b00, resp}, index, 32'hBE03,
              addr);
    u_dec.bursts = 2;

    // A bus error wins over a later abort
    index = sq_tail;
    u_dec.bursts = 8;
    addr = out_buffer(index);
    bus.mem.inject_error(1'b1, addr, addr + 127, resp, 1);
    decode_job(2, 32'hBE04, ST_BUS_ERR, 1'b1);
    wait (bus.bvalid && bus.bresp != 2'b00);
    @(posedge clk);
    abort(index);
    wait_done();
    check_err("data write then abort", ERR_SRC_BUS, {2'b00, XFER_DATA_WRITE, 2'b00, resp}, index,
              32'hBE04, addr);
    bus.mem.clear_errors();
    u_dec.bursts = 2;

    // Completion write: log, halt, rewrite after clear, order kept
    index = sq_tail;
    addr = CQ_BASE + 64'(int'(ctl.cq_tail) * 16);
    bus.mem.inject_error(1'b1, addr, addr + 15, resp, 1);
    decode_job(3, 32'hBE05, ST_OK, 1'b1);
    decode_job(3, 32'hBE06, ST_OK, 1'b1);
    wait (ctl.halted);
    repeat (2) @(posedge clk);
    check_err("completion write", ERR_SRC_CPL_WRITE, 8'(ST_OK), index, 32'hBE05, addr);
    repeat (1000) @(posedge clk);
    fail_if(!ctl.halted || cfg.job_active !== 1'b1 ||
            int'(ctl.sq_head) != (index + 1) % (1 << SQ_LOG2), "rings moved while halted");
    fail_if(expected.size() != 2, "completion recorded while halted");
    halt_clear();
    wait_done();
    fail_if(ctl.halted, "still halted after HALT_CLEAR");
    bus.mem.clear_errors();

    // HALT_CLEAR while not halted has no effect
    halt_clear();
    decode_job(0, 32'hBE07, ST_OK, 1'b1);
    wait_done();
    check_no_err({kind, " cases"});
  endtask

  // A slow error response to a completion write while the next job would fail its checks
  task automatic test_slow_cpl();
    int unsigned index;
    logic [63:0] addr;
    longint unsigned okay_cycle;
    test_name = "slow_cpl";
    $display("[%0d] %s: late SLVERR on a completion write, next job DESC_ERR", cycle, test_name);
    index = sq_tail;
    addr  = CQ_BASE + 64'(int'(ctl.cq_tail) * 16);
    bus.mem.inject_error(1'b1, addr, addr + 15, RESP_SLVERR, 1);
    decode_job(1, 32'h5107, ST_OK, 1'b1);
    expect_job(sq_tail, 32'h5108, ST_DESC_ERR, 1'b0, 1'b0, '0);
    post(8'h09, 1, 8, 2'b00, 32'h5108, OUT_BASE, 64'h0);
    wait (cpl_wr.req_valid);
    bus.mem.write_latency = 200;
    wait (ctl.halted);
    repeat (2) @(posedge clk);
    bus.mem.write_latency = 40;
    check_err("slow completion write", ERR_SRC_CPL_WRITE, 8'(ST_OK), index, 32'h5107, addr);
    fail_if(int'(ctl.sq_head) != (index + 1) % (1 << SQ_LOG2),
            "next descriptor fetched before the completion was written");
    repeat (300) @(posedge clk);
    halt_clear();
    wait (ctl.cpl_event);
    okay_cycle = cycle;
    wait_done();
    fail_if(fetch_cycle <= okay_cycle,
            $sformatf("descriptor fetched at %0d, entry written at %0d", fetch_cycle, okay_cycle));
    index = (index + 1) % (1 << SQ_LOG2);
    check_err("next descriptor", ERR_SRC_DESC, DESC_OPCODE, index, 32'h5108,
              SQ_BASE + 64'(index * 32));
    bus.mem.clear_errors();
    check_no_err("slow completion write");
  endtask

  // Parity errors end the job with PARITY and a log entry
  task automatic test_parity();
    int unsigned index;
    test_name = "parity";
    $display("[%0d] %s: parity errors mid-job and after a long job", cycle, test_name);
    u_dec.duration = 3000;
    u_dec.parity_at = 1500;
    u_dec.parity_mem = MEM_EXT_I2O;
    u_dec.parity_addr = 64'h0012_0345;
    index = sq_tail;
    decode_job(0, 32'h9a01, ST_PARITY, 1'b1);
    wait_done();
    check_bound("parity mid-job", u_dec.parity_cycle);
    check_err("parity", ERR_SRC_PARITY, 8'(MEM_EXT_I2O), index, 32'h9a01, 64'h0012_0345);

    // Parity wins over an abort that follows it
    u_dec.parity_at = 100;
    u_dec.parity_mem = MEM_DECISION;
    index = sq_tail;
    decode_job(1, 32'h9a02, ST_PARITY, 1'b1);
    wait (dec_job.done);
    abort(index);
    wait_done();
    check_err("parity then abort", ERR_SRC_PARITY, 8'(MEM_DECISION), index, 32'h9a02,
              64'h0012_0345);

    // Parity on the encoder
    u_enc.parity_at = 10;
    u_enc.parity_mem = MEM_ENC_ILV;
    u_enc.parity_addr = 64'h77;
    index = sq_tail;
    encode_job(1, 32'h9a03, ST_PARITY, 1'b1);
    wait_done();
    check_bound("parity on the encoder", u_enc.parity_cycle);
    check_err("encoder parity", ERR_SRC_PARITY, 8'(MEM_ENC_ILV), index, 32'h9a03, 64'h77);
    u_dec.parity_at = 0;
    u_enc.parity_at = 0;
    u_dec.duration  = 30;
    check_no_err("parity");
  endtask

  // Recovery bound after a long job, for each stop cause
  task automatic test_bound();
    int unsigned index;
    logic [63:0] addr;
    test_name = "bound";
    $display("[%0d] %s: stop causes right after a long job", cycle, test_name);
    u_dec.duration = 20000;
    decode_job(0, 32'hB0, ST_OK, 1'b1);
    wait_done(40000);

    // Abort with two bursts in flight
    u_dec.duration = 20;
    u_dec.bursts = 16;
    index = sq_tail;
    decode_job(0, 32'hB1, ST_ABORTED, 1'b1);
    wait (dma_wr.req_valid);
    repeat (3) @(posedge clk);
    wait (dma_wr.req_valid);
    abort(index);
    wait_done();
    check_bound("abort with bursts in flight", abort_cycle);

    // Data write error on the last burst of a long job
    u_dec.duration = 20000;
    u_dec.bursts = 4;
    index = sq_tail;
    addr = out_buffer(index) + 64'(48 * 8);
    data_error_job("data write error after a long job", 1'b0, 0, 32'hB2, addr, RESP_SLVERR, 40000);
    void'(err_log.pop_front());

    // Data read error with the full read window busy
    u_enc.duration = 20;
    u_enc.bursts = 12;
    index = sq_tail;
    addr = in_buffer(index) + 64'(16 * 8);
    data_error_job("data read error", 1'b1, 0, 32'hB3, addr, RESP_DECERR);
    void'(err_log.pop_front());
    u_enc.bursts = 2;

    // Parity at the end of a long job
    u_dec.duration = 20000;
    u_dec.parity_at = 19990;
    index = sq_tail;
    decode_job(0, 32'hB4, ST_PARITY, 1'b1);
    wait_done(40000);
    check_bound("parity after a long job", u_dec.parity_cycle);
    void'(err_log.pop_front());
    u_dec.parity_at = 0;
    u_dec.duration = 30;
    u_dec.bursts = 2;
    $display("[%0d] %s: worst recovery %0d cycles", cycle, test_name, bound_worst);
    check_no_err("bound");
  endtask

  // CRC matrix per job: lengths alternating back to back, after DESC_ERR, after aborts in the
  // derivation, and frames arriving or mismatching during it
  task automatic set_crc(int unsigned slot, crc_len_e crc_len, logic [31:0] poly);
    slot_cfg_t c;
    c = slot_cfg_q[slot];
    c.crc_len = crc_len;
    c.crc_poly = poly;
    slot_cfg_q[slot] <= c;
  endtask

  function automatic void expect_crc(int unsigned slot, bit encoder);
    crc_expect.push_back('{slot_cfg_q[slot].crc_len, slot_cfg_q[slot].crc_poly, encoder});
  endfunction

  task automatic wait_last_beat();
    do @(posedge clk); while (!(desc_rd.data_valid && desc_rd.data_ready && desc_rd.data_last));
  endtask

  // Abort visible in the clock that lies the given number of clocks after the check clock
  task automatic abort_after_check(int unsigned index, int unsigned clocks);
    wait_last_beat();
    repeat (clocks) @(posedge clk);
    abort(index);
  endtask

  task automatic test_crc_derive();
    int unsigned index;
    int unsigned latencies[3] = '{0, 1, 40};
    frame_rec_t  kept;
    frame_rec_t  f;
    test_name = "crc_derive";
    $display("[%0d] %s: CRC-16, CRC-32, CRC-24 and none on slots 0 to 3", cycle, test_name);
    set_crc(0, CRC_16, 32'h0000_1021);
    set_crc(1, CRC_32, 32'h04C1_1DB7);
    set_crc(2, CRC_24, 32'h0086_4CFB);
    set_crc(3, CRC_NONE, 32'hFFFF_FFFF);
    @(posedge clk);
    crc_watch = 1'b1;
    crc_checked = 0;
    u_dec.duration = 10;
    u_enc.duration = 10;
    u_dec.bursts = 1;
    u_enc.bursts = 1;

    foreach (latencies[l]) begin
      bus.mem.read_latency  = latencies[l];
      bus.mem.write_latency = latencies[l];
      $display("[%0d] %s: memory latency %0d, back-to-back jobs alternating lengths", cycle,
               test_name, latencies[l]);
      for (int unsigned j = 0; j < 16; j++) begin
        int unsigned slot;
        slot = (j + l) % NUM_SLOTS;
        if (j % 2 == 0) begin
          expect_crc(slot, 1'b0);
          decode_job(slot, 32'hCC00_0000 + 32'(l << 8) + j, ST_OK, 1'b1);
        end else begin
          expect_crc(slot, 1'b1);
          encode_job(slot, 32'hCC00_0000 + 32'(l << 8) + j, ST_OK, 1'b1);
        end
      end
      wait_done();

      // A DESC_ERR job starts no derivation, the next ENCODE still waits for its own
      $display("[%0d] %s: memory latency %0d, ENCODE after a DESC_ERR job", cycle, test_name,
               latencies[l]);
      expect_crc(0, 1'b0);
      decode_job(0, 32'hCD00_0000 + 32'(l << 8), ST_OK, 1'b1);
      index = sq_tail;
      expect_job(index, 32'hCD00_0001 + 32'(l << 8), ST_DESC_ERR, 1'b0, 1'b0, '0);
      post(8'h42, 0, 8, 2'b00, 32'hCD00_0001 + 32'(l << 8), OUT_BASE, 64'h0);
      expect_crc(1, 1'b1);
      encode_job(1, 32'hCD00_0002 + 32'(l << 8), ST_OK, 1'b1);
      expect_crc(2, 1'b0);
      decode_job(2, 32'hCD00_0003 + 32'(l << 8), ST_OK, 1'b1);
      wait_done();
      void'(err_log.pop_front());

      // An abort in each clock of the derivation, then a job on another length
      for (int unsigned k = 0; k <= 8; k++) begin
        index = sq_tail;
        encode_job(1, 32'hCE00_0000 + 32'(l << 8) + k, ST_ABORTED, 1'b0);
        expect_crc(2, 1'b1);
        encode_job(2, 32'hCE00_1000 + 32'(l << 8) + k, ST_OK, 1'b1);
        abort_after_check(index, k);
        wait_done();
      end

      // An aborted DECODE in the derivation leaves its frame, which the next DECODE decodes
      $display("[%0d] %s: memory latency %0d, DECODE aborted in its derivation", cycle, test_name,
               latencies[l]);
      kept = make_frame(0, generation[0], -2, 1'b1, 1'b0);
      frame_q.push_back(kept);
      index = sq_tail;
      expect_job(index, 32'hCF00_0000 + 32'(l << 8), ST_ABORTED, 1'b0, 1'b0, '0);
      post(OP_DECODE, 0, 8, 2'b11, 32'hCF00_0000 + 32'(l << 8), OUT_BASE, 64'h0);
      abort_after_check(index, 1);
      wait_done();
      fail_if(frame_q.size() != 1, "DECODE aborted before dispatch did not leave its frame");
      expect_crc(0, 1'b0);
      index = sq_tail;
      expect_job(index, 32'hCF00_0001 + 32'(l << 8), ST_OK, 1'b1, 1'b0, kept);
      post(OP_DECODE, 0, 8, 2'b11, 32'hCF00_0001 + 32'(l << 8), OUT_BASE, 64'h0);
      wait_done();

      // A frame record arriving in the derivation waits for the matrix
      expect_crc(2, 1'b0);
      f = make_frame(2, generation[2], 3, 1'b0, 1'b1);
      index = sq_tail;
      expect_job(index, 32'hCF00_0002 + 32'(l << 8), ST_OK, 1'b1, 1'b0, f);
      post(OP_DECODE, 2, 8, 2'b11, 32'hCF00_0002 + 32'(l << 8), OUT_BASE, 64'h0);
      wait_last_beat();
      repeat (3) @(posedge clk);
      frame_q.push_back(f);
      wait_done();

      // A mismatched frame in the derivation completes DESC_ERR without waiting for it
      frame_q.push_back(make_frame(3, generation[3] + 1, 0, 1'b0, 1'b0));
      index = sq_tail;
      expect_job(index, 32'hCF00_0003 + 32'(l << 8), ST_DESC_ERR, 1'b0, 1'b0, '0);
      post(OP_DECODE, 3, 8, 2'b00, 32'hCF00_0003 + 32'(l << 8), OUT_BASE, 64'h0);
      wait_last_beat();
      wait (cpl_wr.req_valid && cpl_wr.req_ready);
      fail_if(cycle >= last_beat_cycle + DISPATCH_CLOCKS,
              "frame DESC_ERR waited for the derivation");
      expect_crc(1, 1'b1);
      encode_job(1, 32'hCF00_0004 + 32'(l << 8), ST_OK, 1'b1);
      wait_done();
      check_err("frame in the derivation", ERR_SRC_DESC, DESC_FRAME, index,
                32'hCF00_0003 + 32'(l << 8), SQ_BASE + 64'(index * 32));
    end

    fail_if(crc_expect.size() != 0,
            $sformatf("%0d expected start pulses never came", crc_expect.size()));
    $display("[%0d] %s: %0d matrices checked at their start pulses", cycle, test_name, crc_checked);
    crc_watch = 1'b0;
    bus.mem.read_latency = 40;
    bus.mem.write_latency = 40;
    check_no_err("CRC derivation");
  endtask

  // Reset in mid-traffic, with register writes and an abort in the first cycle after it
  task automatic test_reset();
    frame_rec_t first;
    test_name = "reset";
    $display("[%0d] %s: reset during a job", cycle, test_name);
    u_dec.duration = 20;
    u_dec.bursts   = 8;
    decode_job(0, 32'h4e51, ST_OK, 1'b1);
    decode_job(1, 32'h4e52, ST_OK, 1'b1);
    wait (dma_wr.req_valid);
    repeat (7) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    reset_registers();
    expected.delete();
    err_log.delete();
    repeat (5) @(posedge clk);

    // Registers are written in the first cycle after reset, the frame follows a clock later
    rst_n <= 1'b1;
    u_dec.bursts = 2;
    cfg.enable <= 1'b1;
    ctl.abort_req <= 1'b1;
    ctl.abort_index <= '0;
    first = make_frame(0, generation[0], 5, 1'b1, 1'b0);
    expect_job(0, 32'h4e53, ST_OK, 1'b1, 1'b0, first);
    post(OP_DECODE, 0, 8, 2'b11, 32'h4e53, OUT_BASE, 64'h0);
    @(posedge clk);
    frame_q.push_back(first);
    ctl.abort_req <= 1'b0;
    fail_if(bus.awvalid || bus.arvalid || bus.wvalid || bus.bready || bus.rready ||
            ctl.sq_head != '0 || ctl.cq_tail != '0 || cfg.job_active,
            "not idle in the first cycle after reset");
    for (int unsigned j = 0; j < 5; j++) decode_job(j % NUM_SLOTS, 32'h4e60 + j, ST_OK, 1'b1);
    wait_done();
    check_no_err("reset");
  endtask

  // Ports stay quiet during reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 2 && (ctl.halted || ctl.cpl_event || ctl.err_valid || dec_job.start ||
                                enc_job.start || desc_rd.req_valid || cpl_wr.req_valid)) begin
      $display("FAIL %s: engine active during reset", test_name);
      errors++;
    end
  end

  // Test sequence

  initial begin
    string only;
    int unsigned seed;
    errors = 0;
    posted = 0;
    cycle = 0;
    bound_worst = 0;
    bus_err_cycle = 0;
    abort_cycle = 0;
    ready_cycle = 0;
    fetch_cycle = 0;
    cpl_requests = 0;
    crc_watch = 1'b0;
    crc_checked = 0;
    last_beat_cycle = 0;
    auto_reap = 1'b1;
    test_name = "setup";
    if (!$value$plusargs("test=%s", only)) only = "all";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("[0] control path testbench, S = %0d, test %s", S, only);

    rst_n = 1'b0;

    if (selected(only, "basic")) begin
      fresh_start();
      test_basic();
    end
    if (selected(only, "desc_checks")) begin
      fresh_start();
      test_desc_checks();
    end
    if (selected(only, "slot_latch")) begin
      fresh_start();
      test_slot_latch();
    end
    if (selected(only, "cq_full")) begin
      fresh_start();
      test_cq_full();
    end
    if (selected(only, "abort")) begin
      fresh_start();
      test_abort();
    end
    if (selected(only, "bus_errors")) begin
      fresh_start();
      test_bus_errors(RESP_SLVERR);
      test_bus_errors(RESP_DECERR);
    end
    if (selected(only, "slow_cpl")) begin
      fresh_start();
      test_slow_cpl();
    end
    if (selected(only, "parity")) begin
      fresh_start();
      test_parity();
    end
    if (selected(only, "bound")) begin
      fresh_start();
      test_bound();
    end
    if (selected(only, "reset")) begin
      fresh_start();
      test_reset();
    end
    if (selected(only, "crc_derive")) begin
      fresh_start();
      test_crc_derive();
    end

    // Every posted job has its completion
    test_name = only;
    fail_if(expected.size() != 0, $sformatf("%0d completions never arrived", expected.size()));
    errors += bus.mem.errors + u_dec.errors + u_enc.errors;
    if (errors == 0) begin
      $display("PASS control path %s, %0d jobs, worst recovery %0d cycles", only, posted,
               bound_worst);
      $finish;
    end else begin
      $fatal(1, "FAIL control path %s, %0d errors", only, errors);
    end
  end

endmodule
