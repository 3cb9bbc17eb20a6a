// Register file unit testbench

module tb_regfile #(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1
);

  import rsc_pkg::*;
  import rsc_regfile_ref_pkg::*;
  import rsc_tb_util_pkg::selected;

  localparam longint unsigned DEFAULT_MAX_CYCLES = 4_000_000;
  localparam int unsigned COMMIT_LIMIT = 1500;
  localparam int unsigned TABLE_LIMIT = 1000;
  localparam int unsigned CONVERSION_LIMIT = 400;
  localparam int unsigned NUM_COUNTERS = NUM_STATUS + 8;
  localparam int unsigned MAX_REPORTS = 40;

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C,
    ACC_WC
  } access_e;

  typedef struct {
    logic [11:0] address;
    access_e access;
    logic [31:0] reset_value;
    logic [31:0] stored;
  } reg_desc_t;

  // Clock, reset and bookkeeping
  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned errors;
  int unsigned checks;
  int unsigned seed;
  string test_name;
  string out_dir;
  int slot_log;
  int table_log;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // APB and interrupt
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  rsc_cfg_if cfg_if ();
  rsc_rx_cfg_if rx_if ();
  rsc_job_ctl_if job_if ();

  rsc_regfile #(
      .S    (S),
      .STEPS(STEPS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .cfg(cfg_if.regfile),
      .rx(rx_if.regfile),
      .job(job_if.regfile)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL watchdog: %0d cycles in test %s", cycle, test_name);
      $fatal(1);
    end
  end

  // Count pulses towards the job engine
  int unsigned abort_pulses;
  int unsigned halt_clear_pulses;
  logic [15:0] abort_index_seen;

  always @(posedge clk) begin
    if (rst_n && job_if.abort_req) begin
      abort_pulses <= abort_pulses + 1;
      abort_index_seen <= job_if.abort_index;
    end
    if (rst_n && job_if.halt_clear) halt_clear_pulses <= halt_clear_pulses + 1;
  end

  // Count the clocks of each inner table conversion, while no job is in flight
  int unsigned inner_busy_cycles;
  int unsigned inner_busy_count;
  int unsigned inner_conversions;

  always @(posedge clk) begin
    if (!rst_n) begin
      inner_busy_count <= 0;
    end else if (u_dut.inner_pending) begin
      inner_busy_count <= inner_busy_count + 1;
    end else if (inner_busy_count != 0) begin
      inner_busy_cycles <= inner_busy_count;
      inner_busy_count  <= 0;
      inner_conversions <= inner_conversions + 1;
    end
  end

  // Checks and reports
  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_REPORTS) $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  task automatic tick(int unsigned count = 1);
    repeat (count) @(posedge clk);
  endtask

  // Name a slot to the selection of the configuration interface and let it settle
  task automatic select_slot(int slot);
    cfg_if.sel_slot = SLOT_W'(slot);
    #1;
  endtask

  // APB master. Setup and access are driven at falling edges, and the response is taken at the rising edge.
  task automatic apb_transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output bit slverr);
    @(negedge clk);
    apb_phases(write, address, data, strobe, rdata, slverr);
  endtask

  // Drive the setup and access phases, from a falling edge
  task automatic apb_phases(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
    steps.apb_phases(write, address, data, strobe, rdata, slverr);
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    steps.apb_write(address, data, expect_error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    steps.apb_read(address, data, expect_error);
  endtask

  task automatic apb_expect(input logic [11:0] address, input logic [31:0] expected,
                            input string what);
    steps.apb_expect(address, expected, what);
  endtask

  // Register map of the specification
  reg_desc_t regs[$];

  function automatic void add_reg(logic [11:0] address, access_e access, logic [31:0] reset_value,
                                  logic [31:0] stored);
    reg_desc_t entry;
    entry.address = address;
    entry.access = access;
    entry.reset_value = reset_value;
    entry.stored = stored;
    regs.push_back(entry);
  endfunction

  function automatic void build_map();
    regs.delete();
    add_reg(REG_ID, ACC_RO, 32'h5CCC_1200 | 32'(STEPS << 4) | 32'(S), 32'h0);
    add_reg(REG_CTRL, ACC_RW, 32'h0, 32'h3);
    add_reg(REG_STATUS, ACC_RO, 32'h0, 32'h0);
    add_reg(REG_IRQ_STATUS, ACC_W1C, 32'h0, 32'h1F);
    add_reg(REG_IRQ_ENABLE, ACC_RW, 32'h0, 32'h1F);
    add_reg(REG_ABORT, ACC_WO, 32'h0, 32'h0);
    add_reg(REG_HALT_CLEAR, ACC_WO, 32'h0, 32'h0);
    add_reg(REG_SQ_BASE_LO, ACC_RW, 32'h0, 32'hFFFF_FFE0);
    add_reg(REG_SQ_BASE_HI, ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add_reg(REG_SQ_SIZE, ACC_RW, 32'h0, 32'hF);
    add_reg(REG_SQ_TAIL, ACC_RW, 32'h0, 32'hFFFF);
    add_reg(REG_SQ_HEAD, ACC_RO, 32'h0, 32'h0);
    add_reg(REG_CQ_BASE_LO, ACC_RW, 32'h0, 32'hFFFF_FFF0);
    add_reg(REG_CQ_BASE_HI, ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add_reg(REG_CQ_SIZE, ACC_RW, 32'h0, 32'hF);
    add_reg(REG_CQ_HEAD, ACC_RW, 32'h0, 32'hFFFF);
    add_reg(REG_CQ_TAIL, ACC_RO, 32'h0, 32'h0);
    add_reg(REG_RX_CHAN, ACC_RW, 32'h0000_8801, 32'h0000_FF03);
    add_reg(REG_RX_SLOT, ACC_RW, 32'h0, 32'h3);
    add_reg(REG_MARKER_LO, ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add_reg(REG_MARKER_HI, ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add_reg(REG_SYNC_THRESH, ACC_RW, 32'h00C0_0140, 32'h0FFF_0FFF);
    add_reg(REG_FLYWHEEL, ACC_RW, 32'h3, 32'hF);
    add_reg(REG_CHAN_THRESH, ACC_RW, 32'h100, 32'hFFF);
    for (int n = 0; n < NUM_SLOTS; n++) begin
      logic [11:0] base;
      base = REG_SLOT_BASE + 12'(n) * REG_SLOT_STRIDE;
      add_reg(base + SLOT_OFS_K, ACC_RW, 32'h0, 32'h3FFF);
      add_reg(base + SLOT_OFS_PUNCT, ACC_RW, 32'h0, 32'hFFFF_000F);
      add_reg(base + SLOT_OFS_QPP_F1, ACC_RW, 32'h0, 32'h7FFF);
      add_reg(base + SLOT_OFS_QPP_F2, ACC_RW, 32'h0, 32'h7FFF);
      add_reg(base + SLOT_OFS_CRC, ACC_RW, 32'h0, 32'h3);
      add_reg(base + SLOT_OFS_POLY, ACC_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg(base + SLOT_OFS_OPTIONS, ACC_RW, 32'h0, 32'h31F);
      add_reg(base + SLOT_OFS_COMMIT, ACC_WO, 32'h0, 32'h0);
      add_reg(base + SLOT_OFS_STATUS, ACC_RO, 32'h0, 32'h0);
    end
    for (int e = 0; e < EDGES_MAX; e++) begin
      add_reg(REG_TRELLIS_OUTER + 12'(4 * e), ACC_RW, 32'h0, 32'h7FF);
      add_reg(REG_TRELLIS_INNER + 12'(4 * e), ACC_RW, 32'h0, 32'h7FF);
    end
    add_reg(REG_TABLE_CFG, ACC_RW, 32'h0, 32'h77);
    add_reg(REG_TABLE_COMMIT, ACC_WO, 32'h0, 32'h0);
    add_reg(REG_TABLE_STATUS, ACC_RO, 32'h0, 32'h0);
    for (int i = 0; i < NUM_STATUS; i++) add_reg(REG_STAT_CPL + 12'(4 * i), ACC_WC, 32'h0, 32'h0);
    for (int i = 0; i < 8; i++) add_reg(REG_STAT_FRAMES + 12'(4 * i), ACC_WC, 32'h0, 32'h0);
    add_reg(REG_ERR_INFO, ACC_RO, 32'h0, 32'h0);
    add_reg(REG_ERR_TAG, ACC_RO, 32'h0, 32'h0);
    add_reg(REG_ERR_ADDR_LO, ACC_RO, 32'h0, 32'h0);
    add_reg(REG_ERR_ADDR_HI, ACC_RO, 32'h0, 32'h0);
    add_reg(REG_ERR_COUNT, ACC_RO, 32'h0, 32'h0);
    add_reg(REG_ERR_POP, ACC_WO, 32'h0, 32'h0);
  endfunction

  function automatic int find_reg(logic [11:0] address);
    foreach (regs[i]) if (regs[i].address == address) return i;
    return -1;
  endfunction

  // Drive the job engine and receive path sides to idle
  task automatic idle_inputs();
    cfg_if.job_active = 1'b0;
    cfg_if.sel_slot = '0;
    job_if.sq_head = '0;
    job_if.cq_tail = '0;
    job_if.halted = 1'b0;
    job_if.cpl_event = 1'b0;
    job_if.cpl_okay_handshake = 1'b0;
    job_if.cpl_status = ST_OK;
    job_if.cpl_iters = '0;
    job_if.err_valid = 1'b0;
    job_if.err_source = '0;
    job_if.err_code = '0;
    job_if.err_sq_index = '0;
    job_if.err_tag = '0;
    job_if.err_addr = '0;
    rx_if.sync_state = SYNC_SEARCH;
    clear_rx_events();
  endtask

  function automatic void clear_rx_events();
    rx_if.ev_frame = 1'b0;
    rx_if.ev_flywheel = 1'b0;
    rx_if.ev_slip = 1'b0;
    rx_if.ev_loss = 1'b0;
    rx_if.ev_inverted = 1'b0;
    rx_if.ev_deskew = 1'b0;
    rx_if.ev_overflow = 1'b0;
  endfunction

  task automatic apply_reset(int unsigned length = 4);
    rst_n <= 1'b0;
    tick(length);
    rst_n <= 1'b1;
    tick();
  endtask

  // Access rules and reset values

  task automatic test_access();
    logic [31:0] data;
    logic [31:0] value;
    int index;

    $display("access: reset values of %0d registers", regs.size());
    foreach (regs[i]) begin
      apb_read(regs[i].address, data);
      check(data == regs[i].reset_value, $sformatf(
            "reset value at 0x%03h is 0x%08h, expected 0x%08h",
            regs[i].address,
            data,
            regs[i].reset_value
            ));
      if (regs[i].address == REG_ID)
        $display("access: ID reads 0x%08h, S = %0d, STEPS = %0d", data, S, STEPS);
    end

    $display("access: every word address against the map");
    for (int address = 0; address < 4096; address += 4) begin
      index = find_reg(12'(address));
      apb_read(12'(address), data, index < 0);
      if (index < 0)
        check(data == 32'h0, $sformatf("unmapped read at 0x%03h returns 0x%08h", address, data));
    end
    for (int offset = 1; offset < 4; offset++) begin
      apb_read(REG_CTRL + 12'(offset), data, 1'b1);
      apb_write(REG_IRQ_ENABLE + 12'(offset), 32'h1F, 1'b1);
    end
    apb_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after misaligned writes");

    $display("access: read and write of every RW register");
    apb_write(REG_SQ_SIZE, 32'hF);
    apb_write(REG_CQ_SIZE, 32'hF);
    foreach (regs[i]) begin
      if (regs[i].access != ACC_RW || regs[i].address == REG_CTRL) continue;
      for (int pass = 0; pass < 3; pass++) begin
        value = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom;
        if (regs[i].address == REG_SQ_SIZE || regs[i].address == REG_CQ_SIZE) value |= 32'hF;
        if (regs[i].address == REG_SQ_TAIL || regs[i].address == REG_CQ_HEAD) value &= 32'h7FFF;
        apb_write(regs[i].address, value);
        apb_expect(regs[i].address, value & regs[i].stored, "readback");
      end
    end
    apb_write(REG_CTRL, 32'h3);
    apb_expect(REG_CTRL, 32'h3, "CTRL readback");
    apb_write(REG_CTRL, 32'h0);

    $display("access: read-only registers refuse writes");
    foreach (regs[i]) begin
      if (regs[i].access != ACC_RO) continue;
      apb_read(regs[i].address, data);
      apb_write(regs[i].address, ~data, 1'b1);
      apb_expect(regs[i].address, data, "read-only register after a refused write");
    end

    $display("access: write-only registers read as zero");
    foreach (regs[i]) begin
      if (regs[i].access == ACC_WO) apb_expect(regs[i].address, 32'h0, "write-only register");
    end

    $display("access: partial writes are refused");
    apb_write(REG_MARKER_LO, 32'h1234_5678);
    for (int strobe = 0; strobe < 15; strobe++) begin
      bit slverr;
      apb_transfer(1'b1, REG_MARKER_LO, 32'hDEAD_BEEF, 4'(strobe), data, slverr);
      check(slverr, $sformatf("partial write with pstrb %b completes without pslverr", 4'(strobe)));
    end
    apb_expect(REG_MARKER_LO, 32'h1234_5678, "MARKER_LO after partial writes");

    $display("access: ring index range");
    apb_write(REG_SQ_SIZE, 32'd3);
    apb_write(REG_SQ_TAIL, 32'd7);
    apb_write(REG_SQ_TAIL, 32'd8, 1'b1);
    apb_write(REG_SQ_TAIL, 32'h0001_0000, 1'b1);
    apb_expect(REG_SQ_TAIL, 32'd7, "SQ_TAIL after refused writes");
    apb_write(REG_CQ_SIZE, 32'd0);
    apb_write(REG_CQ_HEAD, 32'd1, 1'b1);
    apb_write(REG_CQ_HEAD, 32'd0);
    apb_write(REG_CQ_SIZE, 32'd2);
    apb_write(REG_CQ_HEAD, 32'd3);

    $display("access: ring configuration locked while enabled or busy");
    apb_write(REG_CTRL, 32'h1);
    apb_write(REG_SQ_BASE_LO, 32'h1000, 1'b1);
    apb_write(REG_CQ_SIZE, 32'd4, 1'b1);
    apb_write(REG_SQ_TAIL, 32'd1);
    apb_write(REG_CTRL, 32'h0);
    cfg_if.job_active = 1'b1;
    apb_write(REG_SQ_BASE_HI, 32'h1, 1'b1);
    apb_expect(REG_STATUS, 32'h1, "STATUS.BUSY");
    cfg_if.job_active = 1'b0;
    apb_write(REG_SQ_BASE_LO, 32'h1234_5678);
    apb_write(REG_SQ_BASE_HI, 32'h0000_00AB);
    apb_write(REG_CQ_BASE_LO, 32'h8765_4321);
    apb_write(REG_CQ_BASE_HI, 32'h0000_00CD);
    apb_write(REG_SQ_SIZE, 32'd5);
    apb_write(REG_CQ_SIZE, 32'd6);
    apb_write(REG_SQ_TAIL, 32'd17);
    apb_write(REG_CQ_HEAD, 32'd33);
    check(job_if.sq_base == 64'h0000_00AB_1234_5660, "sq_base output");
    check(job_if.cq_base == 64'h0000_00CD_8765_4320, "cq_base output");
    check(job_if.sq_log2_size == 4'd5 && job_if.cq_log2_size == 4'd6, "ring size outputs");
    check(job_if.sq_tail == 16'd17 && job_if.cq_head == 16'd33, "ring index outputs");
    job_if.sq_head = 16'd9;
    job_if.cq_tail = 16'd21;
    apb_expect(REG_SQ_HEAD, 32'd9, "SQ_HEAD");
    apb_expect(REG_CQ_TAIL, 32'd21, "CQ_TAIL");

    $display("access: receive path registers");
    apb_write(REG_RX_CHAN, 32'h0000_5A03);
    apb_write(REG_RX_SLOT, 32'd2);
    apb_write(REG_MARKER_LO, 32'h0123_4567);
    apb_write(REG_MARKER_HI, 32'h89AB_CDEF);
    apb_write(REG_SYNC_THRESH, 32'h0234_0567);
    apb_write(REG_FLYWHEEL, 32'd0);
    apb_write(REG_CHAN_THRESH, 32'h0ABC);
    apb_write(REG_CTRL, 32'h2);
    tick(2);
    check(rx_if.rx_enable && rx_if.ch_enable == 2'b11, "rx enable outputs");
    check(rx_if.ch_weight[0] == 4'hA && rx_if.ch_weight[1] == 4'h5, "rx weight outputs");
    check(rx_if.rx_slot == 2'd2 && rx_if.marker == 64'h89AB_CDEF_0123_4567,
          "rx slot and marker outputs");
    check(rx_if.thresh_acquire == 12'h567 && rx_if.thresh_track == 12'h234,
          "sync threshold outputs");
    check(rx_if.thresh_channel == 12'hABC, "channel threshold output");
    check(rx_if.flywheel_max == 4'd1, "MISSES of 0 acts as 1");
    apb_write(REG_RX_SLOT, 32'd1, 1'b1);
    apb_write(REG_MARKER_LO, 32'h0, 1'b1);
    apb_write(REG_MARKER_HI, 32'h0, 1'b1);
    apb_write(REG_SYNC_THRESH, 32'h0, 1'b1);
    apb_write(REG_FLYWHEEL, 32'd5, 1'b1);
    apb_write(REG_CHAN_THRESH, 32'd5, 1'b1);
    apb_write(REG_RX_CHAN, 32'h0000_8801);
    apb_expect(REG_RX_SLOT, 32'd2, "RX_SLOT locked while receiving");
    apb_write(REG_CTRL, 32'h0);

    $display("access: status fields");
    job_if.halted = 1'b1;
    rx_if.sync_state = SYNC_FLYWHEEL;
    apb_expect(REG_STATUS, 32'h0000_0302, "STATUS.HALTED and SYNC_STATE");
    job_if.halted = 1'b0;
    rx_if.sync_state = SYNC_SEARCH;

    $display("access: abort and halt release pulses");
    // Clear the counters with nonblocking writes like their monitor's, as Verilator rejects a mix of both kinds
    // from a class method
    abort_pulses <= 0;
    halt_clear_pulses <= 0;
    apb_write(REG_ABORT, 32'h0000_1234);
    tick(2);
    check(abort_pulses == 0, "ABORT without VALID gives no pulse");
    apb_write(REG_ABORT, 32'h8000_4321);
    tick(2);
    check(abort_pulses == 1 && abort_index_seen == 16'h4321, "ABORT pulse with its index");

    // Send an index with bit 15 set. Rings stop at 2^15 entries, so the engine must see the whole
    // index and match no job with it.
    apb_write(REG_ABORT, 32'h8000_C321);
    tick(2);
    check(abort_pulses == 2 && abort_index_seen == 16'hC321, $sformatf(
          "ABORT pulse with index bit 15 set carries 0x%04h, expected 0xc321", abort_index_seen));
    apb_write(REG_HALT_CLEAR, 32'h1);
    tick(2);
    check(halt_clear_pulses == 0, "HALT_CLEAR while not halted has no effect");
    job_if.halted = 1'b1;
    apb_write(REG_HALT_CLEAR, 32'h1);
    tick(2);
    check(halt_clear_pulses == 1, "HALT_CLEAR while halted gives one pulse");
    job_if.halted = 1'b0;
    tick();
  endtask

  // Slot commits

  function automatic logic [11:0] slot_addr(int slot, logic [11:0] offset);
    return REG_SLOT_BASE + 12'(slot) * REG_SLOT_STRIDE + offset;
  endfunction

  task automatic write_slot(int slot, slot_cfg_t cfg);
    apb_write(slot_addr(slot, SLOT_OFS_K), 32'(cfg.k));
    apb_write(slot_addr(slot, SLOT_OFS_PUNCT), {cfg.punct_mask, 12'h0, cfg.punct_period});
    apb_write(slot_addr(slot, SLOT_OFS_QPP_F1), 32'(cfg.qpp_f1));
    apb_write(slot_addr(slot, SLOT_OFS_QPP_F2), 32'(cfg.qpp_f2));
    apb_write(slot_addr(slot, SLOT_OFS_CRC), 32'(cfg.crc_len));
    apb_write(slot_addr(slot, SLOT_OFS_POLY), cfg.crc_poly);
    apb_write(slot_addr(slot, SLOT_OFS_OPTIONS), {22'h0, cfg.algorithm, 3'h0, cfg.scale});
  endtask

  task automatic wait_slot(int slot, output int unsigned cycles);
    logic [31:0] status;
    cycles = 0;
    do begin
      apb_read(slot_addr(slot, SLOT_OFS_STATUS), status);
      cycles += 2;
    end while (status[SLOT_ST_BUSY] && cycles < 4 * COMMIT_LIMIT);
  endtask

  function automatic slot_cfg_t rate_cfg(int k, int rate);
    slot_cfg_t cfg;
    cfg   = '0;
    cfg.k = K_W'(k);
    case (rate)
      0: begin
        cfg.punct_period = 4'd1;
        cfg.punct_mask   = 16'h03;
      end
      1: begin
        cfg.punct_period = 4'd2;
        cfg.punct_mask   = 16'h07;
      end
      2: begin
        cfg.punct_period = 4'd3;
        cfg.punct_mask   = 16'h17;
      end
      default: begin
        cfg.punct_period = 4'd4;
        cfg.punct_mask   = 16'h57;
      end
    endcase
    cfg.scale = 5'd12;
    return cfg;
  endfunction

  // Random coefficients below N and a random CRC
  function automatic slot_cfg_t finish_cfg(slot_cfg_t cfg);
    int n;
    n = kept_total(cfg);
    if (n > 0) begin
      cfg.qpp_f1 = N_W'($urandom_range(n - 1, 0));
      cfg.qpp_f2 = N_W'($urandom_range(n - 1, 0));
    end
    cfg.crc_len = crc_len_e'($urandom_range(3, 0));
    case (cfg.crc_len)
      CRC_16:  cfg.crc_poly = ($urandom_range(1, 0) != 0) ? 32'h1021 : $urandom;
      CRC_24:  cfg.crc_poly = 32'h0086_4CFB;
      CRC_32:  cfg.crc_poly = 32'h04C1_1DB7;
      default: cfg.crc_poly = $urandom;
    endcase
    cfg.scale = SCALE_W'($urandom_range(16, 0));
    cfg.algorithm = algorithm_e'($urandom_range(2, 0));
    return cfg;
  endfunction

  function automatic slot_cfg_t random_pattern_cfg();
    slot_cfg_t cfg;
    cfg = '0;
    cfg.k = K_W'($urandom_range(K_MAX, K_MIN));
    cfg.punct_period = 4'($urandom_range(PUNCT_P_MAX, 1));
    for (int p = 0; p < int'(cfg.punct_period); p++) begin
      cfg.punct_mask[2*p+:2] = 2'($urandom_range(3, 1));
    end
    return finish_cfg(cfg);
  endfunction

  logic [NUM_SLOTS-1:0][GEN_W-1:0] generation_seen;
  slot_cfg_t [NUM_SLOTS-1:0] active_seen;

  // Follow the generation that a commit of cfg gives the slot
  function automatic void expect_commit(int slot, slot_cfg_t cfg);
    if (frame_shape_changed(active_seen[slot], cfg)) generation_seen[slot] += 1'b1;
    active_seen[slot] = cfg;
  endfunction

  task automatic commit_and_check(int slot, slot_cfg_t cfg, string label);
    steps.commit_and_check(slot, cfg, label);
  endtask

  // Compare the generation step of the last commit with the one the field class gives
  logic [GEN_W-1:0] generation_read;

  task automatic read_generation(int slot);
    logic [31:0] status;
    apb_read(slot_addr(slot, SLOT_OFS_STATUS), status);
    generation_read = status[SLOT_ST_GENERATION+:GEN_W];
  endtask

  task automatic check_generation_step(int slot, bit advances, string label);
    logic [GEN_W-1:0] previous;
    previous = generation_read;
    read_generation(slot);
    check(generation_read == previous + GEN_W'(advances), $sformatf(
          "%s: generation 0x%02h after 0x%02h", label, generation_read, previous));
  endtask

  // Change one field class at a time, where only K, the period and the mask start a new generation
  task automatic test_generation(int slot);
    slot_cfg_t base;
    slot_cfg_t cfg;
    string name;
    bit advances;
    int n;

    base = finish_cfg(rate_cfg(2048, 1));
    base.crc_len = CRC_16;
    base.crc_poly = 32'h1021;
    base.scale = 5'd12;
    base.algorithm = ALG_SOVA_HAGENAUER;
    n = kept_total(base);
    commit_and_check(slot, base, "generation base copy");
    read_generation(slot);

    for (int field = 0; field < 11; field++) begin
      cfg = base;
      advances = 1'b0;
      case (field)
        0: begin
          name = "K";
          cfg.k = 2052;
          advances = 1'b1;
        end
        1: begin
          name = "PERIOD, to an illegal copy";
          cfg.punct_period = 4'd3;
          advances = 1'b1;
        end
        2: begin
          name = "MASK";
          cfg.punct_mask = 16'h0B;
          advances = 1'b1;
        end
        3: begin
          name = "F1";
          cfg.qpp_f1 = N_W'((int'(base.qpp_f1) + 1) % n);
        end
        4: begin
          name = "F2";
          cfg.qpp_f2 = N_W'((int'(base.qpp_f2) + 1) % n);
        end
        5: begin
          name = "LEN";
          cfg.crc_len = CRC_32;
        end
        6: begin
          name = "POLY";
          cfg.crc_poly = 32'h8005;
        end
        7: begin
          name = "SCALE";
          cfg.scale = 5'd16;
        end
        8: begin
          name = "ALGORITHM";
          cfg.algorithm = ALG_MAX_LOG_MAP;
        end
        9: begin
          name = "nothing";
        end
        default: begin
          name = "every decode field";
          cfg.qpp_f1 = N_W'((int'(base.qpp_f1) + 3) % n);
          cfg.qpp_f2 = N_W'((int'(base.qpp_f2) + 5) % n);
          cfg.crc_len = CRC_24;
          cfg.crc_poly = 32'h0086_4CFB;
          cfg.scale = 5'd0;
          cfg.algorithm = ALG_SOVA_BATTAIL;
        end
      endcase
      commit_and_check(slot, cfg, $sformatf("commit changing %s", name));
      check_generation_step(slot, advances, $sformatf("commit changing %s", name));
      commit_and_check(slot, base, $sformatf("return from %s", name));
      check_generation_step(slot, advances, $sformatf("return from %s", name));
    end
  endtask

  task automatic test_slot();
    slot_cfg_t cfg;
    slot_cfg_t other;
    int unsigned cycles;
    logic [31:0] status;
    int rates_k_large[4] = '{8192, 8188, 8192, 8188};
    int rates_k_small[4] = '{8192, 8192, 8192, 8191};

    generation_seen = '0;
    active_seen = '0;

    $display("slot: largest K per rate");
    for (int rate = 0; rate < 4; rate++) begin
      cfg = rate_cfg((S == 8) ? rates_k_large[rate] : rates_k_small[rate], rate);
      cfg = finish_cfg(cfg);
      commit_and_check(rate, cfg, $sformatf("rate %0d largest K", rate));
      select_slot(rate);
      check(cfg_if.slot_der.s_divides_n, $sformatf("rate %0d largest K passes S | N", rate));
    end

    $display("slot: smallest blocks and edge cases");
    cfg = finish_cfg(rate_cfg(64, 0));
    commit_and_check(0, cfg, "K 64 rate 1/2");
    cfg = finish_cfg(rate_cfg(66, 3));
    commit_and_check(1, cfg, "K 66 rate 4/5");
    cfg = finish_cfg(rate_cfg(6144, 1));
    commit_and_check(2, cfg, "K 6144 rate 2/3");
    cfg = rate_cfg(8192, 0);
    cfg.punct_period = 4'd8;
    cfg.punct_mask = 16'hFFFF;
    cfg = finish_cfg(cfg);
    commit_and_check(3, cfg, "period 8 keeping every bit");
    select_slot(3);
    check(cfg_if.slot_der.valid, "period 8 keeping every bit is legal");
    cfg = rate_cfg(4000, 0);
    cfg.punct_period = 4'd8;
    cfg.punct_mask = 16'h5557;
    cfg = finish_cfg(cfg);
    commit_and_check(0, cfg, "period 8 at rate 8/9");
    select_slot(0);
    check(!cfg_if.slot_der.valid, "period 8 at rate 8/9 is illegal");

    $display("slot: illegal configurations");
    cfg = finish_cfg(rate_cfg(63, 0));
    commit_and_check(0, cfg, "K below 64");
    cfg = finish_cfg(rate_cfg(8196, 0));
    commit_and_check(1, cfg, "K above 8192");
    cfg = finish_cfg(rate_cfg(16383, 0));
    commit_and_check(1, cfg, "K at field maximum");
    cfg = finish_cfg(rate_cfg(1024, 0));
    cfg.punct_period = 4'd0;
    commit_and_check(2, cfg, "period 0");
    cfg = finish_cfg(rate_cfg(1024, 0));
    cfg.punct_period = 4'd9;
    cfg.punct_mask = 16'hFFFF;
    commit_and_check(3, cfg, "period 9");
    cfg = finish_cfg(rate_cfg(1024, 1));
    cfg.punct_mask = 16'h0107;
    commit_and_check(0, cfg, "mask bit above 2P");
    cfg = finish_cfg(rate_cfg(1024, 2));
    cfg.punct_mask = 16'h0013;
    commit_and_check(1, cfg, "step keeping nothing");
    cfg = finish_cfg(rate_cfg(1024, 0));
    cfg.punct_period = 4'd2;
    cfg.punct_mask = 16'h0005;
    commit_and_check(2, cfg, "rate above 4/5");
    cfg = finish_cfg(rate_cfg(1024, 0));
    cfg.qpp_f1 = N_W'(kept_total(cfg));
    commit_and_check(3, cfg, "f1 equal to N");
    cfg = finish_cfg(rate_cfg(1024, 0));
    cfg.qpp_f2 = N_W'(kept_total(cfg) + 1);
    commit_and_check(0, cfg, "f2 above N");
    cfg = finish_cfg(rate_cfg(1024, 0));
    cfg.scale = 5'd17;
    commit_and_check(1, cfg, "scale 17");
    cfg = finish_cfg(rate_cfg(1024, 0));
    cfg.algorithm = algorithm_e'(2'd3);
    commit_and_check(0, cfg, "algorithm 3");
    cfg = finish_cfg(rate_cfg(64, 0));
    cfg.crc_len = CRC_32;
    cfg.k = 32;
    commit_and_check(2, cfg, "K not above the CRC");
    cfg = finish_cfg(rate_cfg(1026, 0));
    commit_and_check(3, cfg, "N not a multiple of S");

    $display("slot: random configurations");
    for (int i = 0; i < 48; i++) begin
      cfg = random_pattern_cfg();
      commit_and_check(int'($urandom_range(NUM_SLOTS - 1, 0)), cfg, $sformatf("random %0d", i));
    end

    $display("slot: generation by field");
    test_generation(2);

    $display("slot: queued commits on two slots");
    cfg   = finish_cfg(rate_cfg(4096, 0));
    other = finish_cfg(rate_cfg(2048, 2));
    write_slot(3, cfg);
    write_slot(1, other);
    apb_write(slot_addr(3, SLOT_OFS_COMMIT), 32'h1);
    apb_write(slot_addr(1, SLOT_OFS_COMMIT), 32'h1);
    apb_read(REG_STATUS, status);
    check(status[STATUS_SLOT_BUSY+:NUM_SLOTS] == 4'b1010, "STATUS.SLOT_BUSY with two commits");
    apb_write(slot_addr(2, SLOT_OFS_K), 32'd512);
    wait_slot(1, cycles);
    wait_slot(3, cycles);
    expect_commit(1, other);
    expect_commit(3, cfg);
    select_slot(3);
    check(cfg_if.slot_der.n == derive(cfg, S).n, "queued commit of slot 3 derives its own slot");
    check(cfg_if.slot_der.generation == generation_seen[3], "queued commit generation of slot 3");
    select_slot(1);
    check(cfg_if.slot_der.n == derive(other, S).n, "queued commit of slot 1 derives its own slot");
    check(cfg_if.slot_der.generation == generation_seen[1], "queued commit generation of slot 1");

    $display("slot: selection follows the slot index within the clock");
    for (int n = 0; n < NUM_SLOTS; n++) begin
      select_slot(n);
      check(cfg_if.slot_committed && cfg_if.slot_der.generation == generation_seen[n], $sformatf(
            "selection of slot %0d", n));
    end

    $display("slot: receive slot follows RX_SLOT");
    apb_write(REG_RX_SLOT, 32'd3);
    tick(3);
    select_slot(3);
    check(
        rx_if.rx_n == cfg_if.slot_der.n && rx_if.rx_w == cfg_if.slot_der.w
          && rx_if.rx_generation == cfg_if.slot_der.generation,
        "rx slot values");
    check(rx_if.rx_slot_valid == (cfg_if.slot_der.valid && cfg_if.slot_der.s_divides_n),
          "rx slot usable flag");
  endtask

  // Edge tables

  typedef edge_t table_t[EDGES_MAX];

  function automatic logic parity(logic [7:0] bits);
    return ^bits;
  endfunction

  function automatic logic [3:0] reverse_bits(logic [3:0] value, int nu);
    logic [3:0] result;
    result = '0;
    for (int i = 0; i < nu; i++) result[nu-1-i] = value[i];
    return result;
  endfunction

  // Feedforward rate 1/2 code, newest bit at the LSB or at the MSB of the state
  function automatic table_t feedforward(int nu, logic [7:0] g0, logic [7:0] g1, bit msb);
    table_t rows;
    int e;
    int states;
    states = 1 << nu;
    e = 0;
    for (int e0 = 0; e0 < EDGES_MAX; e0++) rows[e0] = '0;
    for (int q = 0; q < states; q++) begin
      for (int u = 0; u < 2; u++) begin
        logic [7:0] register;
        logic [3:0] next;
        register = 8'((q << 1) | u);
        next = 4'(register & 8'(states - 1));
        rows[e].m = 1'(u);
        rows[e].c = {parity(register & g0), parity(register & g1)};
        rows[e].q_start = msb ? reverse_bits(4'(q), nu) : 4'(q);
        rows[e].q_end = msb ? reverse_bits(next, nu) : next;
        e++;
      end
    end
    return rows;
  endfunction

  // Recursive systematic rate 1/2 code
  function automatic table_t recursive(int nu, logic [7:0] feedback, logic [7:0] forward);
    table_t rows;
    int e;
    int states;
    states = 1 << nu;
    e = 0;
    for (int e0 = 0; e0 < EDGES_MAX; e0++) rows[e0] = '0;
    for (int q = 0; q < states; q++) begin
      for (int u = 0; u < 2; u++) begin
        logic a;
        logic [7:0] register;
        a = 1'(u) ^ parity(8'(q) & feedback);
        register = 8'((q << 1) | a);
        rows[e].m = 1'(u);
        rows[e].c = {1'(u), parity(register & forward)};
        rows[e].q_start = 4'(q);
        rows[e].q_end = 4'(register & 8'(states - 1));
        e++;
      end
    end
    return rows;
  endfunction

  // Recursive rate 1 code 1/(1+D+D^2) in transposed form, state index s1 + 2 s2
  function automatic table_t transposed_inner();
    table_t rows;
    int e;
    e = 0;
    for (int e0 = 0; e0 < EDGES_MAX; e0++) rows[e0] = '0;
    for (int q = 0; q < 4; q++) begin
      for (int u = 0; u < 2; u++) begin
        logic s1;
        logic s2;
        logic y;
        s1 = q[0];
        s2 = q[1];
        y = 1'(u) ^ s1;
        rows[e].m = 1'(u);
        rows[e].c = {1'b0, y};
        rows[e].q_start = 4'(q);
        rows[e].q_end = {2'b00, y, s2 ^ y};
        e++;
      end
    end
    return rows;
  endfunction

  // Rate-1 code in controller form, feedback taps over the state, forward taps over {state, w}
  function automatic table_t rate1(int nu, logic [7:0] feedback, logic [7:0] forward, bit msb);
    table_t rows;
    int e;
    int states;
    states = 1 << nu;
    e = 0;
    for (int e0 = 0; e0 < EDGES_MAX; e0++) rows[e0] = '0;
    for (int q = 0; q < states; q++) begin
      for (int u = 0; u < 2; u++) begin
        logic w;
        logic [7:0] register;
        logic [3:0] next;
        w = 1'(u) ^ parity(8'(q) & feedback);
        register = 8'((q << 1) | w);
        next = 4'(register & 8'(states - 1));
        rows[e].m = 1'(u);
        rows[e].c = {1'b0, parity(register & forward)};
        rows[e].q_start = msb ? reverse_bits(4'(q), nu) : 4'(q);
        rows[e].q_end = msb ? reverse_bits(next, nu) : next;
        e++;
      end
    end
    return rows;
  endfunction

  // Rate-1 code B(D)/A(D) in transposed form, bit i of a mask is the coefficient of D^i
  function automatic table_t rate1_transposed(int nu, logic [7:0] a, logic [7:0] b);
    table_t rows;
    int e;
    e = 0;
    for (int e0 = 0; e0 < EDGES_MAX; e0++) rows[e0] = '0;
    for (int q = 0; q < (1 << nu); q++) begin
      for (int u = 0; u < 2; u++) begin
        logic [5:0] register;
        logic [3:0] next;
        logic y;
        register = 6'(q << 1);
        y = (b[0] & 1'(u)) ^ register[1];
        next = '0;
        for (int i = 1; i <= nu; i++) begin
          next[i-1] = register[i+1] ^ (b[i] & 1'(u)) ^ (a[i] & y);
        end
        rows[e].m = 1'(u);
        rows[e].c = {1'b0, y};
        rows[e].q_start = 4'(q);
        rows[e].q_end = next;
        e++;
      end
    end
    return rows;
  endfunction

  // Rename states by a random permutation that keeps state 0, and shuffle the rows
  function automatic table_t scramble(table_t rows, int nu);
    table_t result;
    int states;
    int perm[M_MAX];
    int order[EDGES_MAX];
    states = 1 << nu;
    for (int q = 0; q < M_MAX; q++) perm[q] = q;
    for (int q = states - 1; q > 1; q--) begin
      int j;
      int t;
      j = int'($urandom_range(q, 1));
      t = perm[q];
      perm[q] = perm[j];
      perm[j] = t;
    end
    for (int e = 0; e < EDGES_MAX; e++) order[e] = e;
    for (int e = 2 * states - 1; e > 0; e--) begin
      int j;
      int t;
      j = int'($urandom_range(e, 0));
      t = order[e];
      order[e] = order[j];
      order[j] = t;
    end
    for (int e = 0; e < EDGES_MAX; e++) begin
      result[e] = rows[order[e]];
      if (e < 2 * states) begin
        result[e].q_start = 4'(perm[rows[order[e]].q_start]);
        result[e].q_end   = 4'(perm[rows[order[e]].q_end]);
      end
    end
    return result;
  endfunction

  function automatic logic [11:0] table_base(bit inner);
    return inner ? REG_TRELLIS_INNER : REG_TRELLIS_OUTER;
  endfunction

  logic [2:0] nu_shadow[2];

  task automatic load_table(bit inner, table_t rows, int nu);
    for (int e = 0; e < EDGES_MAX; e++) apb_write(table_base(inner) + 12'(4 * e), 32'(rows[e]));
    nu_shadow[inner] = 3'(nu);
    apb_write(REG_TABLE_CFG, {25'h0, nu_shadow[1], 1'b0, nu_shadow[0]});
  endtask

  task automatic wait_tables(output int unsigned cycles);
    logic [31:0] status;
    cycles = 0;
    do begin
      apb_read(REG_TABLE_STATUS, status);
      cycles += 2;
    end while ((status[TABLE_ST_PENDING+:2] != 2'b00) && cycles < 4 * TABLE_LIMIT);
  endtask

  task automatic commit_table(bit inner, table_t rows, int nu, string label,
                              output trellis_t result);
    steps.commit_table(inner, rows, nu, label, result);
  endtask

  task automatic test_trellis();
    table_t rows;
    table_t other;
    trellis_t lsb;
    trellis_t msb;
    trellis_t result;
    trellis_t previous;
    int unsigned cycles;
    logic [31:0] status;

    nu_shadow[0] = '0;
    nu_shadow[1] = '0;

    $display("trellis: (7,5) code in both state conventions");
    commit_table(1'b0, feedforward(2, 8'b111, 8'b101, 1'b0), 2, "(7,5) LSB", lsb);
    commit_table(1'b0, feedforward(2, 8'b111, 8'b101, 1'b1), 2, "(7,5) MSB", msb);
    check(lsb.valid && lsb == msb, "(7,5) LSB and MSB tables give the same trellis");

    $display("trellis: recursive 4-state inner code in transposed form");
    commit_table(1'b1, transposed_inner(), 2, "1/(1+D+D^2) transposed", result);
    check(result.valid, "transposed 4-state inner code accepted");
    rows = transposed_inner();
    rows[3].c[1] = 1'b1;
    commit_table(1'b1, rows, 2, "inner code with c[1] set", result);
    check(!result.valid, "inner table with c[1] set flagged");
    commit_table(1'b0, rows, 2, "same rows as outer table", result);
    check(result.valid, "outer table may use c[1]");

    $display("trellis: inner table classes");
    rows = recursive(2, 8'b11, 8'b101);
    for (int e = 0; e < EDGES_MAX; e++) rows[e].c[1] = 1'b0;
    commit_table(1'b1, rows, 2, "general (1+D^2)/(1+D+D^2)", result);
    check(result.valid, "general inner code accepted");
    rows = recursive(2, 8'b00, 8'b101);
    for (int e = 0; e < EDGES_MAX; e++) rows[e].c[1] = 1'b0;
    commit_table(1'b1, rows, 2, "feedforward 1+D^2 inner", result);
    check(!result.valid, "feedforward inner table flagged");
    rows = recursive(2, 8'b11, 8'b110);
    for (int e = 0; e < EDGES_MAX; e++) rows[e].c[1] = 1'b0;
    commit_table(1'b1, rows, 2, "inner outputs independent of the input", result);
    check(!result.valid, "inner table with equal outputs leaving a state flagged");
    rows = recursive(2, 8'b11, 8'b101);
    for (int e = 0; e < EDGES_MAX; e++)
      rows[e].c = (rows[e].q_start == 4'd3) ? ~rows[e].c : rows[e].c;
    for (int e = 0; e < EDGES_MAX; e++) rows[e].c[1] = 1'b0;
    commit_table(1'b1, rows, 2, "inner table that is not linear", result);
    check(!result.valid, "nonlinear inner table flagged");

    $display("trellis: 8 and 16-state codes");
    commit_table(1'b0, feedforward(3, 8'b1111, 8'b1011, 1'b0), 3, "8-state feedforward", result);
    check(result.valid, "8-state feedforward accepted");
    commit_table(1'b0, feedforward(4, 8'b10011, 8'b11101, 1'b1), 4, "16-state feedforward MSB",
                 result);
    check(result.valid, "16-state feedforward MSB accepted");
    commit_table(1'b0, recursive(3, 8'b011, 8'b1101), 3, "8-state recursive", result);
    check(result.valid, "8-state recursive accepted");
    commit_table(1'b0, scramble(feedforward(4, 8'b11001, 8'b00001, 1'b0), 4), 4,
                 "16-state scrambled", result);
    check(result.valid, "16-state scrambled accepted");

    $display("trellis: malformed tables");
    rows = feedforward(2, 8'b111, 8'b101, 1'b0);
    rows[1].q_end = 4'd0;
    commit_table(1'b0, rows, 2, "wrong degree", result);
    check(!result.valid, "wrong degree flagged");
    commit_table(1'b0, feedforward(2, 8'b111, 8'b101, 1'b0), 3, "wrong nu", result);
    check(!result.valid, "table committed with the wrong nu flagged");
    rows = feedforward(2, 8'b111, 8'b101, 1'b0);
    for (int e = 0; e < 8; e++) begin
      rows[e].q_start = (rows[e].q_start == 0) ? 4'd1 : (rows[e].q_start == 1) ? 4'd0 : rows[e].q_start;
      rows[e].q_end = (rows[e].q_end == 0) ? 4'd1 : (rows[e].q_end == 1) ? 4'd0 : rows[e].q_end;
    end
    commit_table(1'b0, rows, 2, "missing 0 -> 0", result);
    check(!result.valid, "missing 0 -> 0 flagged");
    rows = feedforward(2, 8'b111, 8'b101, 1'b0);
    rows[6].q_start = 4'd4;
    commit_table(1'b0, rows, 2, "state out of range", result);
    check(!result.valid, "state out of range flagged");
    rows = feedforward(2, 8'b111, 8'b101, 1'b0);
    rows[1].m = 1'b0;
    commit_table(1'b0, rows, 2, "equal input labels", result);
    check(!result.valid, "equal input labels flagged");
    for (int e = 0; e < EDGES_MAX; e++) rows[e] = '0;
    rows[0] = '{4'd0, 4'd0, 1'b0, 2'b00};
    rows[1] = '{4'd0, 4'd1, 1'b1, 2'b11};
    rows[2] = '{4'd1, 4'd2, 1'b0, 2'b10};
    rows[3] = '{4'd1, 4'd3, 1'b1, 2'b01};
    rows[4] = '{4'd2, 4'd0, 1'b0, 2'b11};
    rows[5] = '{4'd2, 4'd3, 1'b1, 2'b00};
    rows[6] = '{4'd3, 4'd1, 1'b0, 2'b01};
    rows[7] = '{4'd3, 4'd2, 1'b1, 2'b10};
    commit_table(1'b0, rows, 2, "not de Bruijn", result);
    check(!result.valid, "graph that is not de Bruijn flagged");
    commit_table(1'b0, feedforward(2, 8'b111, 8'b101, 1'b0), 0, "nu 0", result);
    check(!result.valid, "nu 0 flagged");
    commit_table(1'b0, feedforward(4, 8'b10011, 8'b11101, 1'b0), 5, "nu 5", result);
    check(!result.valid, "nu 5 flagged");

    $display("trellis: random codes, conventions and row orders");
    for (int i = 0; i < 40; i++) begin
      int nu;
      bit inner;
      nu = int'($urandom_range(NU_MAX, 1));
      inner = 1'($urandom_range(1, 0));
      if (inner) begin
        rows = recursive(nu, 8'($urandom), 8'($urandom));
        for (int e = 0; e < EDGES_MAX; e++) rows[e].c[1] = 1'b0;
      end else if ($urandom_range(1, 0) != 0) begin
        rows = feedforward(nu, 8'($urandom), 8'($urandom), 1'($urandom_range(1, 0)));
      end else begin
        rows = recursive(nu, 8'($urandom), 8'($urandom));
      end
      rows = scramble(rows, nu);
      if ($urandom_range(3, 0) == 0) begin
        int e;
        e = int'($urandom_range(2 * (1 << nu) - 1, 0));
        rows[e].q_end = 4'($urandom_range((1 << nu) - 1, 0));
      end
      commit_table(inner, rows, nu, $sformatf("random %0d nu %0d", i, nu), result);
    end

    $display("trellis: commit held while a job is in flight");
    commit_table(1'b0, feedforward(2, 8'b111, 8'b101, 1'b0), 2, "(7,5) before the held commit",
                 previous);
    load_table(1'b0, feedforward(3, 8'b1111, 8'b1011, 1'b0), 3);
    load_table(1'b1, transposed_inner(), 2);
    cfg_if.job_active = 1'b1;
    apb_write(REG_TABLE_COMMIT, 32'h1);
    tick(3 * TABLE_LIMIT);
    apb_read(REG_TABLE_STATUS, status);
    check(status[TABLE_ST_PENDING+:2] == 2'b01, "outer commit pending while a job runs");
    apb_read(REG_STATUS, status);
    check(status[STATUS_OUTER_PENDING], "STATUS.OUTER_PENDING while a job runs");
    check(cfg_if.trellis_outer == previous, "active outer table unchanged while a job runs");
    apb_write(REG_TRELLIS_OUTER + 12'd8, 32'h0, 1'b1);
    apb_write(REG_TABLE_CFG, 32'h0, 1'b1);
    apb_write(REG_TABLE_COMMIT, 32'h1, 1'b1);
    apb_write(REG_TABLE_COMMIT, 32'h3, 1'b1);
    apb_write(REG_TRELLIS_INNER + 12'd8, 32'(transposed_inner() [2]));
    apb_write(REG_TABLE_COMMIT, 32'h2);
    apb_write(REG_TRELLIS_INNER + 12'd8, 32'h0, 1'b1);
    tick(3 * TABLE_LIMIT);
    apb_read(REG_TABLE_STATUS, status);
    check(status[TABLE_ST_PENDING+:2] == 2'b11, "both commits pending while a job runs");
    @(posedge clk);
    cfg_if.job_active <= 1'b0;
    tick(3);
    check(cfg_if.trellis_outer == renumber(feedforward(3, 8'b1111, 8'b1011, 1'b0), 3, 1'b0),
          "held outer commit applied once no job is in flight");
    check(cfg_if.trellis_inner == renumber(transposed_inner(), 2, 1'b1),
          "held inner commit applied once no job is in flight");
    apb_read(REG_TABLE_STATUS, status);
    check(status[TABLE_ST_PENDING+:2] == 2'b00, "nothing pending after the job");

    $display("trellis: both tables committed together");
    rows  = feedforward(4, 8'b10011, 8'b11101, 1'b0);
    other = transposed_inner();
    load_table(1'b0, rows, 4);
    load_table(1'b1, other, 2);
    apb_write(REG_TABLE_COMMIT, 32'h3);
    wait_tables(cycles);
    check(cfg_if.trellis_outer == renumber(rows, 4, 1'b0) && cfg_if.trellis_inner == renumber(
          other, 2, 1'b1), "outer and inner committed together");
  endtask

  // Interrupts

  task automatic pulse_source(irq_source_e source);
    @(negedge clk);
    case (source)
      IRQ_CPL: job_if.cpl_okay_handshake = 1'b1;
      IRQ_ERR: begin
        job_if.err_valid  = 1'b1;
        job_if.err_source = ERR_SRC_BUS;
      end
      IRQ_HALT: job_if.halted = 1'b1;
      IRQ_SYNC_LOSS: rx_if.ev_loss = 1'b1;
      default: begin
        job_if.err_valid  = 1'b1;
        job_if.err_source = ERR_SRC_PARITY;
      end
    endcase
    @(negedge clk);
    job_if.cpl_okay_handshake = 1'b0;
    job_if.err_valid = 1'b0;
    rx_if.ev_loss = 1'b0;
    job_if.err_source = '0;
  endtask

  task automatic test_irq();
    logic [31:0] data;
    logic [NUM_IRQ-1:0] expected;

    $display("irq: each source sets its own bit");
    for (int source = 0; source < NUM_IRQ; source++) begin
      pulse_source(irq_source_e'(source));
      tick();
      expected = (source == int'(IRQ_PARITY)) ? 5'b10010 : 5'(1 << source);
      apb_expect(REG_IRQ_STATUS, 32'(expected), $sformatf("IRQ_STATUS after source %0d", source));
      check(!irq, "irq low while its source is disabled");
      apb_write(REG_IRQ_ENABLE, 32'(expected));
      tick(2);
      check(irq, $sformatf("irq high once source %0d is enabled", source));
      apb_write(REG_IRQ_STATUS, 32'h1F);
      tick(2);
      check(!irq, "irq low after W1C");
      apb_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C");
      apb_write(REG_IRQ_ENABLE, 32'h0);
      job_if.halted <= 1'b0;
      tick(2);
    end

    $display("irq: halt sets on the rising edge only");
    job_if.halted <= 1'b1;
    tick(3);
    apb_write(REG_IRQ_STATUS, 32'h1F);
    tick(3);
    apb_expect(REG_IRQ_STATUS, 32'h0, "HALT does not set again while halted");
    job_if.halted <= 1'b0;
    tick();

    $display("irq: an event in the cycle of its W1C write keeps the bit");
    apb_write(REG_IRQ_ENABLE, 32'h1F);
    pulse_source(IRQ_CPL);
    tick(2);
    check(irq, "irq high with CPL");
    fork
      apb_write(REG_IRQ_STATUS, 32'h1);
      begin
        @(posedge clk);
        pulse_source(IRQ_CPL);
      end
    join
    apb_expect(REG_IRQ_STATUS, 32'h1, "set wins over W1C");
    apb_write(REG_IRQ_STATUS, 32'h1);
    apb_expect(REG_IRQ_STATUS, 32'h0, "bit clears without a new event");

    $display("irq: masking leaves status intact");
    pulse_source(IRQ_SYNC_LOSS);
    tick();
    apb_write(REG_IRQ_ENABLE, 32'h0);
    tick(2);
    check(!irq, "irq low with the source masked");
    apb_expect(REG_IRQ_STATUS, 32'(1 << IRQ_SYNC_LOSS), "status kept while masked");
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_SYNC_LOSS));
    tick(2);
    check(irq, "irq high again when unmasked");
    apb_write(REG_IRQ_STATUS, 32'h1F);
    apb_write(REG_IRQ_ENABLE, 32'h0);
    data = 0;
  endtask

  // Statistics and error log

  function automatic logic [11:0] counter_addr(int index);
    return (index < NUM_STATUS) ? REG_STAT_CPL + 12'(4 * index) :
        REG_STAT_FRAMES + 12'(4 * (index - NUM_STATUS));
  endfunction

  // Hold one event for a clock, starting at a falling edge
  task automatic hold_completion(status_e status, int iterations);
    job_if.cpl_event  = 1'b1;
    job_if.cpl_status = status;
    job_if.cpl_iters  = ITER_W'(iterations);
    @(negedge clk);
    job_if.cpl_event = 1'b0;
  endtask

  task automatic hold_rx_event(int which);
    case (which)
      0: rx_if.ev_frame = 1'b1;
      1: rx_if.ev_flywheel = 1'b1;
      2: rx_if.ev_slip = 1'b1;
      3: rx_if.ev_loss = 1'b1;
      4: rx_if.ev_inverted = 1'b1;
      5: rx_if.ev_overflow = 1'b1;
      default: rx_if.ev_deskew = 1'b1;
    endcase
    @(negedge clk);
    clear_rx_events();
  endtask

  task automatic hold_error(logic [3:0] source, int number);
    job_if.err_valid = 1'b1;
    job_if.err_source = source;
    job_if.err_code = 8'(number);
    job_if.err_sq_index = 16'(100 + number);
    job_if.err_tag = 32'hA000_0000 + 32'(number);
    job_if.err_addr = 64'h1_0000_0000 + 64'(number * 8);
    @(negedge clk);
    job_if.err_valid = 1'b0;
  endtask

  task automatic completion(status_e status, int iterations);
    @(negedge clk);
    hold_completion(status, iterations);
  endtask

  task automatic rx_event(int which);
    @(negedge clk);
    hold_rx_event(which);
  endtask

  task automatic error_report(logic [3:0] source, int number);
    @(negedge clk);
    hold_error(source, number);
  endtask

  task automatic expect_head(int number, string what);
    apb_expect(REG_ERR_INFO, {16'(100 + number), 8'(number), 4'h0, 4'(ERR_SRC_PARITY)}, what);
    apb_expect(REG_ERR_TAG, 32'hA000_0000 + 32'(number), what);
    apb_expect(REG_ERR_ADDR_LO, 32'(number * 8), what);
    apb_expect(REG_ERR_ADDR_HI, 32'h1, what);
  endtask

  task automatic test_stats();
    int expected[NUM_COUNTERS];
    int iterations;
    logic [31:0] data;

    for (int i = 0; i < NUM_COUNTERS; i++) expected[i] = 0;

    $display("stats: completions per status and iterations");
    iterations = 0;
    for (int i = 0; i < 60; i++) begin
      status_e status;
      int iters;
      status = status_e'($urandom_range(NUM_STATUS - 1, 0));
      iters  = int'($urandom_range(16, 0));
      completion(status, iters);
      if ($urandom_range(2, 0) == 0) tick();
      expected[int'(status)]++;
      iterations += iters;
    end
    expected[NUM_STATUS+6] = iterations;

    $display("stats: receive events");
    for (int i = 0; i < 80; i++) begin
      int which;
      which = int'($urandom_range(6, 0));
      rx_event(which);
      expected[NUM_STATUS+((which==6)?7 : which)]++;
    end
    tick(3);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      apb_expect(counter_addr(i), 32'(expected[i]), $sformatf("counter %0d", i));
    end

    $display("stats: clear on write");
    apb_write(counter_addr(0), 32'h0);
    apb_expect(counter_addr(0), 32'h0, "counter after clear");
    apb_expect(counter_addr(NUM_STATUS), 32'(expected[NUM_STATUS]), "other counter untouched");

    $display("stats: read in the cycle of an increment");
    apb_write(counter_addr(NUM_STATUS), 32'h0);
    fork
      rx_event(0);
      begin
        @(negedge clk);
        apb_expect(counter_addr(NUM_STATUS), 32'h0, "read returns the value before the increment");
      end
    join
    apb_expect(counter_addr(NUM_STATUS), 32'h1, "next read includes the increment");

    $display("stats: write in the cycle of an increment");
    fork
      apb_write(counter_addr(NUM_STATUS), 32'h0);
      rx_event(0);
    join
    tick();
    apb_expect(counter_addr(NUM_STATUS), 32'h1, "clear and increment together count the event");

    $display("stats: error log order, drop count and pop");
    apb_expect(REG_ERR_INFO, 32'h0, "empty log reads 0");
    for (int i = 0; i < 6; i++) error_report(4'(ERR_SRC_PARITY), i);
    tick(2);
    apb_expect(REG_ERR_COUNT, {16'd2, 13'd0, 3'd4}, "log full with two dropped");
    expect_head(0, "oldest entry");
    apb_write(REG_ERR_POP, 32'h1);
    expect_head(1, "entry after one pop");
    apb_write(REG_ERR_POP, 32'h2);
    apb_expect(REG_ERR_COUNT, {16'd0, 13'd0, 3'd3}, "drop count cleared");
    error_report(4'(ERR_SRC_PARITY), 7);
    tick(2);
    fork
      apb_write(REG_ERR_POP, 32'h1);
      begin
        error_report(4'(ERR_SRC_PARITY), 8);
      end
    join
    tick(2);
    apb_expect(REG_ERR_COUNT, {16'd0, 13'd0, 3'd4}, "pop and push on a full log keep the entry");
    expect_head(2, "head after pop and push");
    for (int i = 0; i < 4; i++) apb_write(REG_ERR_POP, 32'h1);
    apb_expect(REG_ERR_COUNT, 32'h0, "log empty after four pops");
    apb_write(REG_ERR_POP, 32'h1);
    apb_expect(REG_ERR_COUNT, 32'h0, "pop of an empty log");
    data = 0;
  endtask

  // Reset in mid-commit

  task automatic test_reset();
    slot_cfg_t cfg;
    logic [31:0] data;
    bit slverr;

    $display("reset: during a slot commit and a table commit");
    cfg = finish_cfg(rate_cfg(8192, 0));
    write_slot(2, cfg);
    load_table(1'b0, feedforward(4, 8'b10011, 8'b11101, 1'b0), 4);
    apb_write(REG_IRQ_ENABLE, 32'h1F);
    pulse_source(IRQ_SYNC_LOSS);
    apb_write(REG_CTRL, 32'h3);
    apb_write(slot_addr(2, SLOT_OFS_COMMIT), 32'h1);
    apb_write(REG_TABLE_COMMIT, 32'h1);
    tick(20);
    check(irq, "irq high before reset");
    apb_read(REG_STATUS, data);
    check(data[STATUS_SLOT_BUSY+2] && data[STATUS_OUTER_PENDING],
          "both commits running before reset");

    rst_n <= 1'b0;
    @(posedge clk);
    check(!apb_pready && !irq, "pready and irq low in reset");
    tick(2);
    check(!apb_pready && !irq, "pready and irq stay low in reset");

    // Setup phase in the first cycle after reset
    rst_n <= 1'b1;
    apb_transfer(1'b0, slot_addr(2, SLOT_OFS_STATUS), 32'h0, 4'h0, data, slverr);
    check(!slverr && data == 32'h0, $sformatf("first-cycle read of SLOT_STATUS 0x%08h", data));
    apb_expect(REG_STATUS, 32'h0, "STATUS after reset");
    apb_expect(REG_TABLE_STATUS, 32'h0, "TABLE_STATUS after reset");
    apb_expect(REG_CTRL, 32'h0, "CTRL after reset");
    apb_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    apb_expect(slot_addr(2, SLOT_OFS_K), 32'h0, "slot shadow after reset");
    for (int n = 0; n < NUM_SLOTS; n++) begin
      select_slot(n);
      check(!cfg_if.slot_committed, $sformatf("slot %0d not committed after reset", n));
    end
    check(!cfg_if.trellis_outer.valid, "no outer table after reset");
    check(!rx_if.rx_enable, "receive path disabled after reset");

    $display("reset: write in the first cycle after reset");
    apply_reset();
    apb_write(REG_MARKER_LO, 32'hCAFE_F00D);
    apb_expect(REG_MARKER_LO, 32'hCAFE_F00D, "first-cycle write");
    write_slot(0, cfg);
    apb_write(slot_addr(0, SLOT_OFS_COMMIT), 32'h1);
    wait_slot(0, data);
    apb_expect(slot_addr(0, SLOT_OFS_STATUS), {
               1'b0,
               15'(derive(cfg, S).n),
               8'd1,
               4'b0,
               1'b0,
               derive(cfg, S).s_divides_n,
               derive(cfg, S).valid,
               1'b1
               }, "commit after reset restarts the generation");
  endtask

  // Inner table classes in every state convention the commit accepts
  task automatic commit_class(table_t rows, int nu, string label, bit accept);
    trellis_t result;
    int unsigned busy_cycles;
    int unsigned conversions;
    conversions = inner_conversions;
    commit_table(1'b1, rows, nu, label, result);
    busy_cycles = inner_busy_cycles;
    check(inner_conversions == conversions + 1, $sformatf(
          "%s: %0d conversions seen", label, inner_conversions - conversions));
    check(result.valid == accept, $sformatf(
          "%s: INNER_VALID %0d, expected %0d", label, result.valid, accept));
    check(busy_cycles > 0 && busy_cycles <= CONVERSION_LIMIT, $sformatf(
          "%s: conversion took %0d cycles", label, busy_cycles));
    $display("  %s: INNER_VALID %0d, %0d cycles", label, result.valid, busy_cycles);
  endtask

  task automatic commit_forms(table_t lsb, table_t msb, table_t transposed, int nu, string label,
                              bit accept, bit transposed_accept);
    commit_class(lsb, nu, {label, " LSB"}, accept);
    commit_class(msb, nu, {label, " MSB"}, accept);
    commit_class(scramble(lsb, nu), nu, {label, " renamed"}, accept);
    commit_class(transposed, nu, {label, " transposed"}, transposed_accept);
  endtask

  task automatic test_trellis_classes();
    table_t rows;
    nu_shadow[0] = '0;
    nu_shadow[1] = '0;

    $display("trellis_classes: feedback codes");
    commit_forms(rate1(2, 8'b11, 8'b001, 1'b0), rate1(2, 8'b11, 8'b001, 1'b1), rate1_transposed(
                 2, 8'b111, 8'b001), 2, "1/(1+D+D^2)", 1'b1, 1'b1);
    commit_forms(rate1(4, 8'b1100, 8'b00001, 1'b0), rate1(4, 8'b1100, 8'b00001, 1'b1),
                 rate1_transposed(4, 8'b11001, 8'b00001), 4, "1/(1+D^3+D^4)", 1'b1, 1'b1);

    $display("trellis_classes: general codes");
    commit_forms(rate1(2, 8'b11, 8'b101, 1'b0), rate1(2, 8'b11, 8'b101, 1'b1), rate1_transposed(
                 2, 8'b111, 8'b101), 2, "(1+D^2)/(1+D+D^2)", 1'b1, 1'b1);
    commit_forms(rate1(4, 8'b1100, 8'b11011, 1'b0), rate1(4, 8'b1100, 8'b11011, 1'b1),
                 rate1_transposed(4, 8'b11001, 8'b11011), 4, "(1+D+D^3+D^4)/(1+D^3+D^4)", 1'b1,
                 1'b1);
    commit_forms(rate1(4, 8'b1100, 8'b10111, 1'b0), rate1(4, 8'b1100, 8'b10111, 1'b1),
                 rate1_transposed(4, 8'b11001, 8'b10111), 4, "(1+D+D^2+D^4)/(1+D^3+D^4)", 1'b1,
                 1'b1);

    // Transposed, this code has no shift-register graph
    $display("trellis_classes: non-minimal feedback code");
    commit_forms(rate1(2, 8'b10, 8'b011, 1'b0), rate1(2, 8'b10, 8'b011, 1'b1), rate1_transposed(
                 2, 8'b101, 8'b011), 2, "(1+D)/(1+D^2)", 1'b1, 1'b0);

    $display("trellis_classes: feedforward codes");
    commit_forms(rate1(2, 8'b00, 8'b111, 1'b0), rate1(2, 8'b00, 8'b111, 1'b1), rate1_transposed(
                 2, 8'b001, 8'b111), 2, "1+D+D^2", 1'b0, 1'b0);
    commit_forms(rate1(1, 8'b1, 8'b11, 1'b0), rate1(1, 8'b1, 8'b11, 1'b1), rate1_transposed(
                 1, 8'b11, 8'b11), 1, "(1+D)/(1+D)", 1'b0, 1'b0);
    commit_forms(rate1(2, 8'b01, 8'b101, 1'b0), rate1(2, 8'b01, 8'b101, 1'b1), rate1_transposed(
                 2, 8'b011, 8'b101), 2, "(1+D^2)/(1+D)", 1'b0, 1'b0);

    $display("trellis_classes: non-linear tables");
    rows = rate1(2, 8'b11, 8'b101, 1'b0);
    for (int e = 0; e < 8; e++) if (rows[e].q_start == 4'd3) rows[e].c[0] = ~rows[e].c[0];
    commit_class(rows, 2, "(1+D^2)/(1+D+D^2) with the outputs of state 3 inverted", 1'b0);
    commit_class(scramble(rows, 2), 2, "the same renamed", 1'b0);

    $display("trellis_classes: edge 0 -> 0 with input 1");
    rows = rate1(2, 8'b11, 8'b101, 1'b0);
    for (int e = 0; e < 8; e++) rows[e].m = ~rows[e].m;
    commit_class(rows, 2, "(1+D^2)/(1+D+D^2) with inverted inputs", 1'b0);
    commit_class(scramble(rows, 2), 2, "the same renamed", 1'b0);
    rows = rate1(2, 8'b11, 8'b001, 1'b1);
    for (int e = 0; e < 8; e++) rows[e].m = ~rows[e].m;
    commit_class(rows, 2, "1/(1+D+D^2) MSB with inverted inputs", 1'b1);
  endtask


  // Concurrent requests

  // Edges are numbered by the value of cycle before the edge. An input set at the falling edge where cycle is n is
  // sampled at edge n, and a read whose setup is sampled at edge n returns the state left by edge n - 1.
  typedef enum int {
    MEET_FRAMES,
    MEET_ITERATIONS,
    MEET_IRQ,
    MEET_ERR_LEVEL,
    MEET_ERR_FULL,
    MEET_ERR_DROPPED
  } meet_kind_e;

  localparam int unsigned MEET_SEARCH = 8;
  localparam longint unsigned MEET_LEAD = 3;

  // Track the end of every slot commit and the outer table change seen on the configuration port
  logic [NUM_SLOTS-1:0] watch_busy;
  int unsigned slot_ends;
  longint unsigned slot_end_edge;
  trellis_t watch_outer;
  int unsigned outer_changes;
  longint unsigned outer_change_edge;

  always @(posedge clk) begin
    watch_busy <= u_dut.slot_busy;
    watch_outer <= cfg_if.trellis_outer;
    if (rst_n && (watch_busy & ~u_dut.slot_busy) != '0) begin
      slot_ends <= slot_ends + 1;
      slot_end_edge <= cycle - 1;
    end
    if (rst_n && cfg_if.trellis_outer != watch_outer) begin
      outer_changes <= outer_changes + 1;
      outer_change_edge <= cycle - 1;
    end
  end

  task automatic wait_negedge(longint unsigned edge_number, string what);
    @(negedge clk);
    while (cycle < edge_number) @(negedge clk);
    check(cycle == edge_number, $sformatf("%s: due at edge %0d, reached at edge %0d", what, edge_number, cycle));
  endtask

  // APB transfer whose setup is sampled at a given edge, the write applied at the next one
  task automatic apb_at(input bit write, input logic [11:0] address, input logic [31:0] data,
                        input longint unsigned setup_edge, output logic [31:0] rdata, output bit slverr);
    wait_negedge(setup_edge, $sformatf("APB setup at 0x%03h", address));
    apb_phases(write, address, data, write ? 4'hF : 4'h0, rdata, slverr);
  endtask

  task automatic error_entry_at(int number, longint unsigned edge_number);
    wait_negedge(edge_number, "error entry");
    hold_error(4'(ERR_SRC_PARITY), number);
  endtask

  // Drive one event of a kind, sampled at the given edge
  task automatic meet_event(meet_kind_e kind, longint unsigned edge_number);
    case (kind)
      MEET_FRAMES: begin
        wait_negedge(edge_number, "frame event");
        hold_rx_event(0);
      end
      MEET_ITERATIONS: begin
        wait_negedge(edge_number, "completion event");
        hold_completion(ST_OK, 5);
      end
      MEET_IRQ: begin
        wait_negedge(edge_number, "completion response");
        job_if.cpl_okay_handshake = 1'b1;
        @(negedge clk);
        job_if.cpl_okay_handshake = 1'b0;
      end
      MEET_ERR_LEVEL: error_entry_at(2, edge_number);
      MEET_ERR_FULL: error_entry_at(5, edge_number);
      default: error_entry_at(7, edge_number);
    endcase
  endtask

  task automatic empty_log();
    logic [31:0] count;
    for (int i = 0; i < 8; i++) begin
      apb_read(REG_ERR_COUNT, count);
      if (count[2:0] == 0) break;
      apb_write(REG_ERR_POP, 32'h1);
    end
    apb_write(REG_ERR_POP, 32'h2);
  endtask

  // Bring a kind to its state before the event
  task automatic meet_prepare(meet_kind_e kind);
    case (kind)
      MEET_FRAMES: begin
        apb_write(REG_STAT_FRAMES, 32'h0);
        repeat (3) rx_event(0);
      end
      MEET_ITERATIONS: begin
        apb_write(REG_STAT_ITERATIONS, 32'h0);
        completion(ST_OK, 2);
      end
      MEET_IRQ: begin
        apb_write(REG_IRQ_ENABLE, 32'h1);
        apb_write(REG_IRQ_STATUS, 32'h1F);
      end
      MEET_ERR_LEVEL: begin
        empty_log();
        error_report(4'(ERR_SRC_PARITY), 1);
      end
      MEET_ERR_FULL: begin
        empty_log();
        for (int i = 1; i <= 4; i++) error_report(4'(ERR_SRC_PARITY), i);
      end
      default: begin
        empty_log();
        for (int i = 1; i <= 6; i++) error_report(4'(ERR_SRC_PARITY), i);
      end
    endcase
    tick(4);
  endtask

  function automatic logic [11:0] meet_address(meet_kind_e kind);
    case (kind)
      MEET_FRAMES: return REG_STAT_FRAMES;
      MEET_ITERATIONS: return REG_STAT_ITERATIONS;
      MEET_IRQ: return REG_IRQ_STATUS;
      MEET_ERR_LEVEL, MEET_ERR_FULL: return REG_ERR_COUNT;
      default: return REG_ERR_COUNT;
    endcase
  endfunction

  // Keep the part of the register that the event changes
  function automatic logic [31:0] meet_field(meet_kind_e kind, logic [31:0] data);
    case (kind)
      MEET_IRQ: return data & 32'h1;
      MEET_ERR_LEVEL: return data & 32'h7;
      MEET_ERR_FULL, MEET_ERR_DROPPED: return data >> 16;
      default: return data;
    endcase
  endfunction

  // Find the edge at which the event shows in its register, by reads at every setup edge after the event
  task automatic meet_visible(meet_kind_e kind, string label, output longint visible_offset);
    logic [31:0] old_value;
    logic [31:0] data;
    bit slverr;
    longint unsigned event_edge;
    visible_offset = 0;
    for (int d = 0; d <= MEET_SEARCH; d++) begin
      meet_prepare(kind);
      apb_read(meet_address(kind), old_value);
      event_edge = cycle + 2 * MEET_LEAD;
      fork
        meet_event(kind, event_edge);
        apb_at(1'b0, meet_address(kind), 32'h0, event_edge + longint'(d), data, slverr);
      join
      tick(4);
      if (meet_field(kind, data) != meet_field(kind, old_value)) begin
        visible_offset = longint'(d) - 1;
        $display("concurrent: %s shows in reads whose setup is %0d edges after the event", label, d);
        return;
      end
    end
    check(1'b0, $sformatf("%s: event never seen in %0d reads", label, MEET_SEARCH + 1));
  endtask

  // Data of the write that meets the event
  function automatic logic [31:0] meet_write_data(meet_kind_e kind);
    case (kind)
      MEET_FRAMES, MEET_ITERATIONS: return 32'h0;
      MEET_IRQ: return 32'h1;
      MEET_ERR_DROPPED: return 32'h2;
      default: return 32'h1;
    endcase
  endfunction

  // Check the register after a write applied at offset -1, 0 or 1 from the edge where the event shows
  task automatic meet_expect(meet_kind_e kind, int offset, string label);
    string what;
    logic [31:0] data;
    what = $sformatf("%s, write applied %0d edges from the event's edge", label, offset);
    case (kind)
      MEET_FRAMES: apb_expect(REG_STAT_FRAMES, (offset <= 0) ? 32'd1 : 32'd0, what);
      MEET_ITERATIONS: apb_expect(REG_STAT_ITERATIONS, (offset <= 0) ? 32'd5 : 32'd0, what);
      MEET_IRQ: begin
        apb_expect(REG_IRQ_STATUS, (offset <= 0) ? 32'h1 : 32'h0, what);
        check(irq == (offset <= 0), $sformatf("%s: irq %0d", what, irq));
      end
      MEET_ERR_LEVEL: begin
        apb_expect(REG_ERR_COUNT, 32'd1, what);
        expect_head(2, what);
      end
      MEET_ERR_FULL: begin
        apb_expect(REG_ERR_COUNT, (offset <= 0) ? 32'd4 : {16'd1, 16'd3}, what);
        expect_head(2, what);
        for (int i = 0; i < 3; i++) apb_write(REG_ERR_POP, 32'h1);
        if (offset <= 0) expect_head(5, {what, ", the entry that met the pop"});
        else apb_expect(REG_ERR_COUNT, {16'd1, 16'd0}, {what, ", the entry dropped"});
      end
      default: begin
        apb_read(REG_ERR_COUNT, data);
        check(data[31:16] == ((offset <= 0) ? 16'd1 : 16'd0), $sformatf(
              "%s: DROPPED %0d, expected %0d", what, data[31:16], (offset <= 0) ? 1 : 0));
      end
    endcase
  endtask

  task automatic meet_register(meet_kind_e kind, string label);
    longint visible_offset;
    longint unsigned event_edge;
    logic [31:0] data;
    bit slverr;
    meet_visible(kind, label, visible_offset);
    for (int offset = -1; offset <= 1; offset++) begin
      meet_prepare(kind);
      event_edge = cycle + 2 * MEET_LEAD;
      fork
        meet_event(kind, event_edge);
        apb_at(1'b1, meet_address(kind) + ((kind == MEET_ERR_LEVEL || kind == MEET_ERR_FULL ||
               kind == MEET_ERR_DROPPED) ? 12'h4 : 12'h0), meet_write_data(kind),
               event_edge + visible_offset + longint'(offset) - 1, data, slverr);
      join
      check(!slverr, $sformatf("%s: write refused", label));
      tick(4);
      meet_expect(kind, offset, label);
    end
  endtask

  // Writes around the end of a slot commit, and a COMMIT write and a status read at the same edges
  task automatic meet_slot();
    slot_cfg_t cfg[2];
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] poly;
    logic [11:0] address;
    bit slverr;
    bit busy;
    int unsigned ends;
    longint unsigned go_edge;
    longint unsigned length[2];
    longint unsigned setup_edge;
    int hits[3][2];

    // Alternate K, so that every trial's commit starts a new generation
    cfg[0] = finish_cfg(rate_cfg(2048, 1));
    cfg[1] = cfg[0];
    cfg[1].k = 2052;
    select_slot(1);
    for (int shape = 1; shape >= 0; shape--) begin
      write_slot(1, cfg[shape]);
      ends = slot_ends;
      go_edge = cycle + 2 * MEET_LEAD;
      apb_at(1'b1, slot_addr(1, SLOT_OFS_COMMIT), 32'h1, go_edge, data, slverr);
      while (slot_ends == ends) tick();
      length[shape] = slot_end_edge - go_edge - 1;
      $display("concurrent: slot commit of K %0d ends %0d edges after its COMMIT write", cfg[shape].k,
               length[shape]);
    end
    hits = '{default: 0};

    for (int trial = 0; trial < 12; trial++) begin
      int which;
      int offset;
      int shape;
      which = trial / 4;
      offset = trial % 4 - 2;
      shape = (trial + 1) % 2;
      apb_write(slot_addr(1, SLOT_OFS_K), 32'(cfg[shape].k));
      apb_read(slot_addr(1, SLOT_OFS_STATUS), status);
      apb_read(slot_addr(1, SLOT_OFS_POLY), poly);
      ends = slot_ends;
      go_edge = cycle + 2 * MEET_LEAD;
      apb_at(1'b1, slot_addr(1, SLOT_OFS_COMMIT), 32'h1, go_edge, data, slverr);
      setup_edge = go_edge + 1 + length[shape] + longint'(offset);
      address = (which == 0) ? slot_addr(1, SLOT_OFS_POLY) : (which == 1) ?
          slot_addr(1, SLOT_OFS_STATUS) : slot_addr(1, SLOT_OFS_COMMIT);
      apb_at(which != 1, address, (which == 0) ? ~poly : 32'h1, setup_edge, data, slverr);
      while (slot_ends == ends) tick();
      busy = setup_edge <= slot_end_edge;
      if (setup_edge == slot_end_edge) hits[which][0]++;
      if (setup_edge == slot_end_edge + 1) hits[which][1]++;
      case (which)
        0: begin
          check(slverr == busy, $sformatf(
                "shadow write with setup %0d edges after the commit end: pslverr %0d, expected %0d",
                longint'(setup_edge) - longint'(slot_end_edge), slverr, busy));
          apb_expect(slot_addr(1, SLOT_OFS_POLY), busy ? poly : ~poly, "POLY after a write at the commit end");
        end
        1: begin
          check(!slverr && data[SLOT_ST_BUSY] == busy &&
                data[15:8] == (busy ? status[15:8] : status[15:8] + 8'd1), $sformatf(
                "SLOT_STATUS read with setup %0d edges after the commit end: 0x%08h, generation before 0x%02h",
                longint'(setup_edge) - longint'(slot_end_edge), data, status[15:8]));
        end
        default: begin
          check(slverr == busy, $sformatf(
                "COMMIT write with setup %0d edges after the commit end: pslverr %0d, expected %0d",
                longint'(setup_edge) - longint'(slot_end_edge), slverr, busy));
          if (!busy) while (slot_ends == ends + 1) tick();
          tick(2);
          apb_read(slot_addr(1, SLOT_OFS_STATUS), data);
          check(data[15:8] == status[15:8] + 8'd1, $sformatf(
                "generation 0x%02h after a COMMIT write at the commit end and a commit of the same K, 0x%02h before",
                data[15:8], status[15:8]));
        end
      endcase
    end
    for (int which = 0; which < 3; which++)
      check(hits[which][0] != 0 && hits[which][1] != 0, $sformatf(
            "access kind %0d at the commit end: %0d setups in the last busy cycle, %0d in the first free one",
            which, hits[which][0], hits[which][1]));
  endtask

  // Writes around the change of the active outer table when the job in flight ends
  task automatic meet_table();
    table_t rows[2];
    logic [31:0] data;
    logic [31:0] row;
    logic [31:0] table_cfg;
    bit slverr;
    bit pending;
    int unsigned changes;
    longint unsigned idle_edge;
    longint unsigned delay;
    longint unsigned setup_edge;
    int hits[3][2];

    rows[0] = feedforward(2, 8'b111, 8'b101, 1'b0);
    rows[1] = feedforward(2, 8'b111, 8'b101, 1'b1);
    rows[1][0].c = ~rows[1][0].c;
    nu_shadow[0] = '0;
    nu_shadow[1] = 3'd1;
    hits = '{default: 0};
    delay = 0;
    for (int trial = -1; trial < 12; trial++) begin
      int which;
      int offset;
      which = (trial < 0) ? 0 : trial / 4;
      offset = (trial < 0) ? 0 : trial % 4 - 2;
      load_table(1'b0, rows[(trial+2)%2], 2);
      apb_read(REG_TRELLIS_OUTER + 12'd80, row);
      apb_read(REG_TABLE_CFG, table_cfg);
      cfg_if.job_active = 1'b1;
      apb_write(REG_TABLE_COMMIT, 32'h1);
      tick(2 * CONVERSION_LIMIT);
      changes = outer_changes;
      idle_edge = cycle + 2 * MEET_LEAD;
      if (trial < 0) begin
        wait_negedge(idle_edge, "job end");
        cfg_if.job_active = 1'b0;
        while (outer_changes == changes) tick();
        delay = outer_change_edge - idle_edge;
        $display("concurrent: active outer table changes %0d edges after the job in flight ends", delay);
        continue;
      end
      setup_edge = idle_edge + delay + longint'(offset);
      fork
        begin
          wait_negedge(idle_edge, "job end");
          cfg_if.job_active = 1'b0;
        end
        case (which)
          0: apb_at(1'b1, REG_TRELLIS_OUTER + 12'd80, ~row & 32'h7FF, setup_edge, data, slverr);
          1: apb_at(1'b1, REG_TABLE_CFG, table_cfg ^ 32'h30, setup_edge, data, slverr);
          default: apb_at(1'b0, REG_TABLE_STATUS, 32'h0, setup_edge, data, slverr);
        endcase
      join
      while (outer_changes == changes) tick();
      pending = setup_edge <= outer_change_edge;
      if (setup_edge == outer_change_edge) hits[which][0]++;
      if (setup_edge == outer_change_edge + 1) hits[which][1]++;
      case (which)
        0: begin
          check(slverr == pending, $sformatf(
                "table row write with setup %0d edges after the table change: pslverr %0d, expected %0d",
                longint'(setup_edge) - longint'(outer_change_edge), slverr, pending));
          apb_expect(REG_TRELLIS_OUTER + 12'd80, pending ? row : ~row & 32'h7FF, "row after a write at the change");
        end
        1: begin
          check(slverr == pending, $sformatf(
                "TABLE_CFG write with setup %0d edges after the table change: pslverr %0d, expected %0d",
                longint'(setup_edge) - longint'(outer_change_edge), slverr, pending));
          apb_expect(REG_TABLE_CFG, pending ? table_cfg : table_cfg ^ 32'h30, "TABLE_CFG after a write at the change");
          apb_write(REG_TABLE_CFG, table_cfg);
        end
        default: begin
          check(!slverr && data[5:4] == {1'b0, pending} && data[0] == 1'b1, $sformatf(
                "TABLE_STATUS read with setup %0d edges after the table change: 0x%08h",
                longint'(setup_edge) - longint'(outer_change_edge), data));
        end
      endcase
      check(cfg_if.trellis_outer == renumber(rows[(trial+2)%2], 2, 1'b0), "outer table after the held commit");
    end
    for (int which = 0; which < 3; which++)
      check(hits[which][0] != 0 && hits[which][1] != 0, $sformatf(
            "access kind %0d at the table change: %0d setups in the last pending cycle, %0d in the first after",
            which, hits[which][0], hits[which][1]));
  endtask

  // Drive HALTED or the job in flight to its level before or after the change
  function automatic void set_level(bit halt, bit changed);
    if (halt) job_if.halted = changed;
    else cfg_if.job_active = !changed;
  endfunction

  // Raise HALTED or drop the job in flight at one edge, and meet it with the write that depends on it
  task automatic meet_level(bit halt, string label);
    logic [31:0] data;
    bit slverr;
    bit seen;
    int unsigned pulses;
    longint unsigned change_edge;
    longint visible_offset;

    visible_offset = 0;
    seen = 1'b0;
    for (int d = 0; d <= MEET_SEARCH && !seen; d++) begin
      set_level(halt, 1'b0);
      tick(4);
      change_edge = cycle + 2 * MEET_LEAD;
      fork
        begin
          wait_negedge(change_edge, label);
          set_level(halt, 1'b1);
        end
        apb_at(1'b0, REG_STATUS, 32'h0, change_edge + longint'(d), data, slverr);
      join
      if (data[halt ? STATUS_HALTED : STATUS_BUSY] == halt) begin
        seen = 1'b1;
        visible_offset = longint'(d) - 1;
        $display("concurrent: %s shows in reads whose setup is %0d edges after the change", label, d);
      end
    end
    check(seen, $sformatf("%s: change never seen in STATUS", label));

    // HALT_CLEAR acts on the state of its access cycle, and a refused write is decided in its setup cycle
    for (int offset = 0; offset <= 1; offset++) begin
      bit early;
      set_level(halt, 1'b0);
      tick(4);
      pulses = halt_clear_pulses;
      change_edge = cycle + 2 * MEET_LEAD;
      early = offset == 0;
      fork
        begin
          wait_negedge(change_edge, label);
          set_level(halt, 1'b1);
        end
        if (halt) apb_at(1'b1, REG_HALT_CLEAR, 32'h1, change_edge + visible_offset + longint'(offset) - 1, data, slverr);
        else apb_at(1'b1, REG_CQ_BASE_LO, 32'(offset + 1) << 4, change_edge + visible_offset + longint'(offset),
                    data, slverr);
      join
      tick(4);
      if (halt) begin
        check(!slverr && halt_clear_pulses == pulses + (early ? 0 : 1), $sformatf(
              "HALT_CLEAR with its access in the %s cycle of the halt: %0d release pulses", early ? "last free" :
              "first halted", halt_clear_pulses - pulses));
        job_if.halted = 1'b0;
      end else begin
        check(slverr == early, $sformatf(
              "CQ_BASE_LO write with setup in the %s cycle after the job: pslverr %0d", early ? "last busy" :
              "first free", slverr));
        apb_expect(REG_CQ_BASE_LO, early ? 32'h0 : 32'h20, "CQ_BASE_LO after a write as the job ends");
      end
    end
    tick(2);
  endtask

  task automatic test_concurrent();
    $display("concurrent: statistics counter cleared as it increments");
    meet_register(MEET_FRAMES, "STAT_FRAMES");
    $display("concurrent: STAT_ITERATIONS cleared as a completion adds to it");
    meet_register(MEET_ITERATIONS, "STAT_ITERATIONS");
    $display("concurrent: IRQ_STATUS cleared as its source fires");
    meet_register(MEET_IRQ, "IRQ_STATUS.CPL");
    $display("concurrent: ERR_POP as an entry arrives");
    meet_register(MEET_ERR_LEVEL, "ERR_COUNT.LEVEL");
    meet_register(MEET_ERR_FULL, "ERR_COUNT.DROPPED with the log full");
    $display("concurrent: CLEAR_DROPPED as an entry is dropped");
    meet_register(MEET_ERR_DROPPED, "ERR_COUNT.DROPPED");
    $display("concurrent: accesses at the end of a slot commit");
    meet_slot();
    $display("concurrent: accesses as a held table commit takes effect");
    meet_table();
    $display("concurrent: HALT_CLEAR as the rings halt");
    meet_level(1'b1, "STATUS.HALTED");
    $display("concurrent: ring setup as the job in flight ends");
    meet_level(1'b0, "STATUS.BUSY");
  endtask

  // Steps that the tests take many times, as class methods, because Verilator inlines a module task at every
  // call and would otherwise build each test into one very large C++ function
  class test_steps;
    task apb_phases(input bit write, input logic [11:0] address, input logic [31:0] data,
                    input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = write;
      apb_paddr = address;
      apb_pwdata = data;
      apb_pstrb = write ? strobe : 4'h0;
      @(negedge clk);
      apb_penable = 1'b1;
      @(posedge clk);
      check(apb_pready === 1'b1, $sformatf("pready high in the access phase at 0x%03h", address));
      rdata  = apb_prdata;
      slverr = apb_pslverr;
      #1;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
    endtask

    task apb_write(input logic [11:0] address, input logic [31:0] data,
                   input bit expect_error = 1'b0);
      logic [31:0] rdata;
      bit slverr;
      apb_transfer(1'b1, address, data, 4'hF, rdata, slverr);
      check(slverr == expect_error, $sformatf(
            "write 0x%08h to 0x%03h: pslverr %0d, expected %0d", data, address, slverr, expect_error
            ));
    endtask

    task apb_read(input logic [11:0] address, output logic [31:0] data,
                  input bit expect_error = 1'b0);
      bit slverr;
      apb_transfer(1'b0, address, 32'h0, 4'h0, data, slverr);
      check(slverr == expect_error, $sformatf(
            "read of 0x%03h: pslverr %0d, expected %0d", address, slverr, expect_error));
    endtask

    task apb_expect(input logic [11:0] address, input logic [31:0] expected,
                    input string what);
      logic [31:0] data;
      apb_read(address, data);
      check(data == expected, $sformatf(
            "%s at 0x%03h reads 0x%08h, expected 0x%08h", what, address, data, expected));
    endtask

    task commit_and_check(int slot, slot_cfg_t cfg, string label);
      slot_derived_t expected;
      slot_derived_t actual;
      slot_cfg_t active;
      logic [31:0] status;
      int unsigned cycles;
      bit usable;
      logic [CRC_MAX_W-1:0] poly_mask;

      write_slot(slot, cfg);
      apb_write(slot_addr(slot, SLOT_OFS_COMMIT), 32'h1);
      apb_read(slot_addr(slot, SLOT_OFS_STATUS), status);
      check(status[SLOT_ST_BUSY], $sformatf("%s: BUSY after COMMIT", label));
      apb_write(slot_addr(slot, SLOT_OFS_K), 32'd100, 1'b1);
      apb_write(slot_addr(slot, SLOT_OFS_COMMIT), 32'h1, 1'b1);
      apb_expect(slot_addr(slot, SLOT_OFS_K), 32'(cfg.k), "shadow K during its commit");
      wait_slot(slot, cycles);
      check(cycles <= COMMIT_LIMIT, $sformatf("%s: commit took %0d cycles", label, cycles));

      expected = derive(cfg, S);
      usable = expected.valid && expected.s_divides_n;
      expect_commit(slot, cfg);
      apb_read(slot_addr(slot, SLOT_OFS_STATUS), status);
      check(
          status == {1'b0, 15'(expected.n), generation_seen[slot], 4'b0, 1'b0, expected.s_divides_n,
                       expected.valid, 1'b1},
          $sformatf(
          "%s: SLOT_STATUS 0x%08h (N %0d valid %0d S|N %0d)",
          label,
          status,
          expected.n,
          expected.valid,
          expected.s_divides_n
          ));

      select_slot(slot);
      actual = cfg_if.slot_der;
      check(actual.generation == generation_seen[slot], $sformatf("%s: generation", label));
      actual.generation = '0;
      if (usable) begin
        check(actual == expected, $sformatf("%s: derived values differ from the reference", label));
        if (actual != expected) begin
          $display("  n %0d/%0d w %0d/%0d off_pi %0d/%0d off_delta %0d/%0d dd %0d.%0d/%0d.%0d",
                   actual.n, expected.n, actual.w, expected.w, actual.qpp_off_pi,
                   expected.qpp_off_pi, actual.qpp_off_delta, expected.qpp_off_delta,
                   actual.qpp_bank_dd, actual.qpp_off_dd, expected.qpp_bank_dd, expected.qpp_off_dd);
          $display("  bank_pi %h/%h bank_delta %h/%h", actual.qpp_bank_pi, expected.qpp_bank_pi,
                   actual.qpp_bank_delta, expected.qpp_bank_delta);
          $display("  rd_step %h/%h rd_phase %h/%h own %h/%h", actual.rd_step, expected.rd_step,
                   actual.rd_phase, expected.rd_phase, actual.own_step, expected.own_step);
          $display("  enc %0d %0d / %0d %0d", actual.enc_delta0, actual.enc_dd, expected.enc_delta0,
                   expected.enc_dd);
        end
      end else begin
        check(
            actual.n == expected.n && actual.valid == expected.valid
              && actual.s_divides_n == expected.s_divides_n,
            $sformatf("%s: N, VALID and S_DIVIDES_N of an unusable slot", label));
      end

      case (cfg.crc_len)
        CRC_16:  poly_mask = 32'h0000_FFFF;
        CRC_24:  poly_mask = 32'h00FF_FFFF;
        CRC_32:  poly_mask = 32'hFFFF_FFFF;
        default: poly_mask = 32'h0;
      endcase
      active = cfg;
      active.crc_poly = cfg.crc_poly & poly_mask;
      check(cfg_if.slot_cfg == active, $sformatf("%s: active copy", label));
      check(cfg_if.slot_committed, $sformatf("%s: committed flag", label));

      if (slot_log != 0) begin
        $fdisplay(slot_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", S, cfg.k,
                  cfg.punct_period, cfg.punct_mask, cfg.qpp_f1, cfg.qpp_f2, crc_length(cfg.crc_len),
                  cfg.crc_poly, cfg.scale, cfg.algorithm, cfg_if.slot_der.valid,
                  cfg_if.slot_der.s_divides_n, cfg_if.slot_der.n, usable);
        if (usable) begin
          $fdisplay(slot_log, "  %0d %0d %0d %0d %0d %0d %0d %0d", actual.w, actual.enc_delta0,
                    actual.enc_dd, actual.qpp_off_pi, actual.qpp_off_delta, actual.qpp_off_dd,
                    actual.qpp_bank_dd, 0);
          for (int t = 0; t < S; t++) begin
            $fdisplay(slot_log, "  %0d %0d %0d %0d %0d", actual.qpp_bank_pi[t],
                      actual.qpp_bank_delta[t], actual.rd_step[t], actual.rd_phase[t],
                      actual.own_step[t]);
          end
        end
      end
    endtask

    task commit_table(bit inner, table_t rows, int nu, string label,
                      output trellis_t result);
      trellis_t expected;
      int unsigned cycles;
      logic [31:0] status;

      load_table(inner, rows, nu);
      apb_write(REG_TABLE_COMMIT, inner ? 32'h2 : 32'h1);
      wait_tables(cycles);
      check(cycles <= TABLE_LIMIT, $sformatf("%s: table commit took %0d cycles", label, cycles));
      expected = renumber(rows, nu, inner);
      result   = inner ? cfg_if.trellis_inner : cfg_if.trellis_outer;
      check(result == expected, $sformatf("%s: trellis %h, expected %h", label, result, expected));
      apb_read(REG_TABLE_STATUS, status);
      check(status[inner?1 : 0] == expected.valid, $sformatf("%s: TABLE_STATUS valid bit", label));
      if (table_log != 0) begin
        $fwrite(table_log, "%0d %0d", inner, nu);
        for (int e = 0; e < EDGES_MAX; e++) $fwrite(table_log, " %0d", rows[e]);
        $fwrite(table_log, " %h\n", result);
      end
    endtask
  endclass

  test_steps steps = new;

  // Call each test from its own class method. Verilator inlines a module task into its caller but keeps a
  // class method as a C++ function of its own, so the tests do not all land in the function of the main block.
  class test_runner;
    task run_access();
      test_access();
    endtask

    task run_slot();
      test_slot();
    endtask

    task run_trellis();
      test_trellis();
    endtask

    task run_trellis_classes();
      test_trellis_classes();
    endtask

    task run_irq();
      test_irq();
    endtask

    task run_stats();
      test_stats();
    endtask

    task run_concurrent();
      test_concurrent();
    endtask

    task run_reset();
      test_reset();
    endtask
  endclass

  test_runner runner = new;

  // Main

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    abort_pulses = 0;
    halt_clear_pulses = 0;
    abort_index_seen = '0;
    slot_ends = 0;
    outer_changes = 0;
    seed = 1;
    max_cycles = DEFAULT_MAX_CYCLES;
    out_dir = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));

    slot_log  = 0;
    table_log = 0;
    if (out_dir != "") begin
      slot_log  = $fopen({out_dir, "/slot_cases.txt"}, "w");
      table_log = $fopen({out_dir, "/table_cases.txt"}, "w");
    end

    $display("tb_regfile: S %0d, test %s, seed %0d", S, test_name, seed);
    build_map();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    idle_inputs();
    rst_n = 1'b0;
    apply_reset();

    if (selected(test_name, "access")) runner.run_access();
    if (selected(test_name, "slot")) begin
      apply_reset();
      runner.run_slot();
    end
    if (selected(test_name, "trellis")) begin
      apply_reset();
      runner.run_trellis();
    end
    if (selected(test_name, "trellis_classes")) begin
      apply_reset();
      runner.run_trellis_classes();
    end
    if (selected(test_name, "irq")) begin
      apply_reset();
      runner.run_irq();
    end
    if (selected(test_name, "stats")) begin
      apply_reset();
      runner.run_stats();
    end
    if (selected(test_name, "concurrent")) begin
      apply_reset();
      runner.run_concurrent();
    end
    if (selected(test_name, "reset")) begin
      apply_reset();
      runner.run_reset();
    end

    if (slot_log != 0) $fclose(slot_log);
    if (table_log != 0) $fclose(table_log);
    tick(2);
    if (checks == 0) begin
      $display("FAIL tb_regfile: unknown test %s, nothing checked", test_name);
      $fatal(1);
    end else if (errors != 0) begin
      $display("FAIL tb_regfile %s: %0d of %0d checks failed", test_name, errors, checks);
      $fatal(1);
    end
    $display("PASS tb_regfile %s: %0d checks, %0d cycles", test_name, checks, cycle);
    $finish;
  end

endmodule
