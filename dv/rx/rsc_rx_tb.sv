// Receive path testbench

module rsc_rx_tb
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_SMALL,
    parameter int unsigned STEPS = 1
);

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 4000;
  localparam int unsigned CHECK_WINDOW = 4;
  localparam int unsigned MAX_PRINT = 10;
  localparam int unsigned NUM_CH = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_n_q = 1'b0;
  logic reset_q = 1'b0;

  logic s_tvalid[NUM_CH];
  logic s_tready[NUM_CH];
  logic [SYM_W-1:0] s_tdata[NUM_CH];
  logic [0:0] s_tuser[NUM_CH];
  logic accepted[NUM_CH];

  rsc_rx_cfg_if cfg ();
  rsc_rx_sym_if sym ();
  rsc_frame_if frame ();
  rsc_llr_rd_if #(
      .S    (S),
      .STEPS(STEPS)
  ) rd ();

  // Design under test
  rsc_ingress u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_a_tvalid(s_tvalid[CH_A]),
      .s_a_tready(s_tready[CH_A]),
      .s_a_tdata (s_tdata[CH_A]),
      .s_a_tuser (s_tuser[CH_A]),
      .s_b_tvalid(s_tvalid[CH_B]),
      .s_b_tready(s_tready[CH_B]),
      .s_b_tdata (s_tdata[CH_B]),
      .s_b_tuser (s_tuser[CH_B]),
      .cfg       (cfg),
      .sym       (sym)
  );

  rsc_frame_sync u_frame_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .sym  (sym),
      .cfg  (cfg),
      .frame(frame)
  );

  rsc_llr_store #(
      .S    (S),
      .STEPS(STEPS)
  ) u_llr_store (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .rd   (rd)
  );

  always #(CLOCK_HALF) clk = !clk;

  // Test parameters
  string out_dir;
  string case_name;
  int unsigned seed;
  int unsigned p_n;
  int unsigned p_w;
  int unsigned p_delay;
  int unsigned p_jitter;
  int unsigned p_reset_at;
  int unsigned p_trials;
  int unsigned p_records;
  int unsigned p_symbols;
  int unsigned p_enable;
  int unsigned p_pause;
  int unsigned p_parity_record;
  int unsigned p_parity_word;
  bit paused;
  int unsigned pause_checks;

  // Receive configuration changes: after change_at[i] accepted pairs the receive path is disabled, the
  // receive slot with its generation, N and W is changed and the path is enabled again
  int unsigned change_at[$];
  int unsigned change_slot[$];
  int unsigned change_gen[$];
  int unsigned change_n[$];
  int unsigned change_w[$];
  int unsigned changes_done;

  // Source streams, idle cycles and symbols
  int unsigned src_gap[NUM_CH][$];
  logic [6:0] src_sym[NUM_CH][$];
  int unsigned sent[NUM_CH];
  bit source_done[NUM_CH];

  // Expected records
  bit exp_loss[$];
  int unsigned exp_frame[$];
  bit exp_checked[$];
  bit exp_inverted[$];
  bit exp_flywheel[$];
  bit exp_slip_known[$];
  int exp_slip[$];
  int unsigned exp_slot[$];
  int unsigned exp_gen[$];
  int unsigned exp_n[$];
  llr_t exp_content[$][$];

  // Results
  int unsigned errors;
  int unsigned received;
  int unsigned last_record_cycle;
  longint unsigned cycle;
  int unsigned stall_cycles;
  int unsigned first_cycle_checks;
  int unsigned reset_event_checks;
  bit resetting;
  bit armed;
  int unsigned straddle_cycles;
  int unsigned ev_count[7];
  int unsigned match_ptr;
  bit matched[$];
  bit loss_before[$];
  int unsigned garbage;
  int unsigned exp_flywheel_events;
  int unsigned exp_loss_events;
  int unsigned exp_overflow_events;
  int unsigned overflow_events;
  bit holding_q;
  int unsigned parity_reads;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_PRINT) begin
      $display("[%0t] ERROR: %s", $time, message);
    end
  endfunction

  // Read the case files written by gen_frames.py
  task automatic load_case();
    int fd;
    int code;
    string key;
    int unsigned value;
    logic [31:0] marker_hi;
    logic [31:0] marker_lo;
    string kind;
    int unsigned f;
    int unsigned chk;
    int unsigned inv;
    int unsigned fly;
    int unsigned known;
    int unsigned slip;
    int unsigned v;
    int unsigned rslot;
    int unsigned rgen;
    int unsigned rn;
    llr_t content[$];

    fd = $fopen({out_dir, "/cfg.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cfg.txt", out_dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s %h\n", key, value);
      if (code != 2) break;
      case (key)
        "n": p_n = value;
        "w": p_w = value;
        "marker_hi": marker_hi = value;
        "marker_lo": marker_lo = value;
        "thr_acq": cfg.thresh_acquire = SYNC_THRESH_W'(value);
        "thr_track": cfg.thresh_track = SYNC_THRESH_W'(value);
        "thr_chan": cfg.thresh_channel = SYNC_THRESH_W'(value);
        "fly_max": cfg.flywheel_max = SYNC_MISS_W'(value);
        "enable": p_enable = value;
        "weight_a": cfg.ch_weight[CH_A] = WEIGHT_W'(value);
        "weight_b": cfg.ch_weight[CH_B] = WEIGHT_W'(value);
        "slot": cfg.rx_slot = SLOT_W'(value);
        "generation": cfg.rx_generation = GEN_W'(value);
        "consumer_delay": p_delay = value;
        "consumer_jitter": p_jitter = value;
        "reset_at": p_reset_at = value;
        "trials": p_trials = value;
        "records": p_records = value;
        "symbols": p_symbols = value;
        "pause": p_pause = value;
        "parity_record": p_parity_record = value;
        "parity_word": p_parity_word = value;
        "change_at": begin
          change_at.push_back(value);
          change_slot.push_back(0);
          change_gen.push_back(0);
          change_n.push_back(0);
          change_w.push_back(0);
        end
        "change_slot": change_slot[change_slot.size()-1] = value;
        "change_gen": change_gen[change_gen.size()-1] = value;
        "change_n": change_n[change_n.size()-1] = value;
        "change_w": change_w[change_w.size()-1] = value;
        default: $fatal(1, "unknown key %s in cfg.txt", key);
      endcase
    end
    $fclose(fd);
    cfg.marker = {marker_hi, marker_lo};
    cfg.ch_enable = NUM_CHANNELS'(p_enable);
    cfg.rx_n = N_W'(p_n);
    cfg.rx_w = W_W'(p_w);
    if (p_w * S != p_n) $fatal(1, "frame length %0d is not a multiple of S = %0d", p_n, S);
    for (int i = 0; i < change_at.size(); i++) begin
      if (change_w[i] * S != change_n[i])
        $fatal(1, "frame length %0d is not a multiple of S = %0d", change_n[i], S);
      $display("rsc_rx_tb: after %0d pairs, receive slot %0d generation %0d N = %0d W = %0d",
               change_at[i], change_slot[i], change_gen[i], change_n[i], change_w[i]);
    end

    for (int c = 0; c < NUM_CH; c++) begin
      fd = $fopen({out_dir, c == CH_A ? "/chan_a.txt" : "/chan_b.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open channel file in %s", out_dir);
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%h %h\n", value, v);
        if (code != 2) break;
        src_gap[c].push_back(value);
        src_sym[c].push_back(7'(v));
      end
      $fclose(fd);
    end

    fd = $fopen({out_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", out_dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd, "%s %h %h %h %h %h %h %h %h %h\n", kind, f, chk, inv, fly, known, slip, rslot, rgen, rn
      );
      if (code != 10) break;
      content.delete();
      if (kind == "F" && chk != 0) begin
        for (int i = 0; i < rn; i++) begin
          code = $fscanf(fd, "%h", v);
          content.push_back(llr_t'(v));
        end
      end
      exp_loss.push_back(kind == "L");
      exp_frame.push_back(f);
      exp_checked.push_back(chk != 0);
      exp_inverted.push_back(inv != 0);
      exp_flywheel.push_back(fly != 0);
      exp_slip_known.push_back(known != 0);
      exp_slip.push_back(int'(signed'(16'(slip))));
      exp_slot.push_back(rslot);
      exp_gen.push_back(rgen);
      exp_n.push_back(rn);
      exp_content.push_back(content);
      matched.push_back(1'b0);
      loss_before.push_back(1'b0);
    end
    $fclose(fd);
    $display("rsc_rx_tb: S = %0d, N = %0d, W = %0d, %0d symbols per channel, %0d expected records",
             S, p_n, p_w, src_sym[CH_A].size(), exp_loss.size());
  endtask

  // Sample every handshake at the clock edge
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      accepted[c] <= s_tvalid[c] && s_tready[c];
    end
    rst_n_q <= rst_n;
    reset_q <= !rst_n;
  end

  // Drive one channel: idle cycles, then hold the symbol until it is taken
  task automatic run_source(int c);
    @(negedge clk);
    for (int i = 0; i < src_sym[c].size(); i++) begin
      if (src_gap[c][i] != 0) begin
        s_tvalid[c] = 1'b0;
        s_tdata[c]  = 'x;
        s_tuser[c]  = 'x;
        repeat (src_gap[c][i]) @(negedge clk);
      end
      s_tvalid[c] = 1'b1;
      s_tdata[c]  = src_sym[c][i][SYM_W-1:0];
      s_tuser[c]  = src_sym[c][i][SYM_W];
      do begin
        @(negedge clk);
      end while (!accepted[c]);
      sent[c]++;
    end
    s_tvalid[c] = 1'b0;
    source_done[c] = 1'b1;
  endtask

  // Compare one record of the design against the expected list
  function automatic bit same_content(int unsigned idx, const ref llr_t got[$]);
    if (!exp_checked[idx] || got.size() != exp_content[idx].size()) return 1'b0;
    for (int i = 0; i < exp_content[idx].size(); i++) begin
      if (got[i] !== exp_content[idx][i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check the slot and generation of the head record before its frame is read
  function automatic void check_fields(frame_rec_t rec);
    int unsigned idx;
    idx = received;
    if (p_trials != 0 || idx >= exp_loss.size() || rec.loss != exp_loss[idx]) return;
    if (int'(rec.slot) != exp_slot[idx] || int'(rec.generation) != exp_gen[idx]) begin
      fail($sformatf(
           "record %0d: slot %0d generation %0d, expected %0d %0d (frame %0d)",
           idx,
           rec.slot,
           rec.generation,
           exp_slot[idx],
           exp_gen[idx],
           exp_frame[idx]
           ));
    end
  endfunction

  function automatic void check_record(frame_rec_t rec, const ref llr_t got[$]);
    int unsigned idx;
    logic signed [15:0] slip;
    slip = rec.slip;
    if (p_trials != 0) begin
      // Find the frame among the next few expected ones
      if (rec.loss) begin
        if (match_ptr < loss_before.size()) loss_before[match_ptr] = 1'b1;
        return;
      end
      for (int j = match_ptr; j < match_ptr + CHECK_WINDOW && j < exp_loss.size(); j++) begin
        if (same_content(j, got) && (rec.inverted == exp_inverted[j])) begin
          matched[j] = !rec.flywheel;
          match_ptr  = j + 1;
          return;
        end
      end
      garbage++;
      return;
    end

    // Records behind the last expected one come from the closing marker
    idx = received;
    if (idx >= exp_loss.size()) return;
    if (rec.loss != exp_loss[idx]) begin
      fail($sformatf(
           "record %0d: loss %0d, expected %0d (frame %0d)",
           idx,
           rec.loss,
           exp_loss[idx],
           exp_frame[idx]
           ));
      return;
    end
    if (rec.loss) return;
    if (rec.inverted != exp_inverted[idx] || rec.flywheel != exp_flywheel[idx]) begin
      fail($sformatf(
           "frame %0d: inverted %0d flywheel %0d, expected %0d %0d",
           exp_frame[idx],
           rec.inverted,
           rec.flywheel,
           exp_inverted[idx],
           exp_flywheel[idx]
           ));
    end
    if (exp_slip_known[idx] && int'(slip) != exp_slip[idx]) begin
      fail($sformatf("frame %0d: slip %0d, expected %0d", exp_frame[idx], slip, exp_slip[idx]));
    end
    if (exp_checked[idx] && got.size() != exp_n[idx]) begin
      fail($sformatf(
           "frame %0d: read as %0d symbols (N of slot %0d generation %0d), expected %0d",
           exp_frame[idx],
           got.size(),
           rec.slot,
           rec.generation,
           exp_n[idx]
           ));
    end
    if (exp_checked[idx]) begin
      for (int i = 0; i < exp_n[idx] && i < got.size(); i++) begin
        if (got[i] !== exp_content[idx][i]) begin
          fail($sformatf(
               "frame %0d symbol %0d: LLR %0d, expected %0d",
               exp_frame[idx],
               i,
               got[i],
               exp_content[idx][i]
               ));
          break;
        end
      end
    end
  endfunction

  // Parity bits to flip in the stored frame: two banks of one word, then the upper bank alone
  // three words later, so the lowest bank must win and a lone upper bank must be named
  localparam int unsigned PARITY_LOW_BANK = S / 2 - 1;
  localparam int unsigned PARITY_HIGH_BANK = S - 1;
  localparam int unsigned PARITY_SECOND_WORD = 3;

  event flip_now;
  int unsigned flip_buffer;
  int unsigned flip_word;
  logic [S-1:0] flip_banks;

  // Flip from inside the generate loop, so each call reaches its own bank instance. A stored
  // word holds STEPS symbols and then one parity bit per symbol.
  for (genvar b = 0; b < 2; b++) begin : g_flip_buffer
    for (genvar t = 0; t < S; t++) begin : g_flip_bank
      always @(flip_now) begin
        if (flip_buffer == b && flip_banks[t]) begin
          u_llr_store.g_buf[b].g_bank[t].u_ram.flip_bit(flip_word / STEPS,
                                                        STEPS * LLR_W + flip_word % STEPS);
        end
      end
    end
  end

  task automatic flip_parity(int unsigned buffer, int unsigned word, logic [S-1:0] banks);
    $display("[%0t] flipping the parity bit of symbol offset %0d in buffer %0d, banks %b", $time,
             word, buffer, banks);
    flip_buffer = buffer;
    flip_word   = word;
    flip_banks  = banks;
    ->flip_now;

    // Let every macro take this flip before the next, as each passes its flips through one event
    #1;
  endtask

  // Parity result expected on a port with offset j of the frame being read
  function automatic void expect_parity(bit corrupted, int unsigned port, int unsigned j);
    int unsigned want_bank;
    bit want_err;
    want_err  = corrupted && (j == p_parity_word || j == p_parity_word + PARITY_SECOND_WORD);
    want_bank = (j == p_parity_word) ? PARITY_LOW_BANK : PARITY_HIGH_BANK;
    if (want_err) parity_reads++;
    if (rd.rd_parity_err[port] !== want_err) begin
      fail($sformatf(
           "port %0d offset %0d: rd_parity_err %b, expected %b",
           port,
           j,
           rd.rd_parity_err[port],
           want_err
           ));
    end else if (want_err && int'(rd.rd_err_bank[port]) != want_bank) begin
      fail($sformatf(
           "port %0d offset %0d: parity error names bank %0d, expected %0d",
           port,
           j,
           rd.rd_err_bank[port],
           want_bank
           ));
    end
  endfunction

  // Read every offset of the head frame once, one per clock through the only port
  task automatic read_one_port(bit corrupted, int unsigned w, ref llr_t got[$]);
    for (int j = 0; j <= w + 1 && rst_n; j++) begin
      if (j > 1) begin
        if (!rd.rd_valid[0]) fail("read data not valid two clocks after the request");
        expect_parity(corrupted, 0, j - 2);
        for (int t = 0; t < S; t++) got[t*w+j-2] = rd.rd_llr[0][t];
      end
      rd.rd_en[0] = (j < w);
      rd.rd_offset[0] = W_W'(j);
      if (j <= w) @(negedge clk);
    end
    rd.rd_en = '0;
  endtask

  // Read every offset of the head frame once through both ports: clocks with both ports in
  // order or swapped, with port A or port B alone, and idle clocks
  task automatic read_two_ports(bit corrupted, int unsigned w, ref llr_t got[$]);
    localparam int unsigned LATENCY = 2;
    localparam int unsigned PORT_B = STEPS - 1;
    logic [STEPS-1:0] used[$];
    logic [STEPS-1:0][W_W-1:0] offsets[$];
    logic [STEPS-1:0] use_port;
    logic [STEPS-1:0][W_W-1:0] at;
    int unsigned next;
    int unsigned in_flight;
    int unsigned offset;
    next = 0;
    in_flight = 0;
    while ((next < w || in_flight > 0) && rst_n) begin
      // Check the clock issued two clocks ago
      if (used.size() == LATENCY) begin
        use_port = used.pop_front();
        at = offsets.pop_front();
        for (int p = 0; p < STEPS; p++) begin
          if (rd.rd_valid[p] !== use_port[p]) begin
            fail($sformatf("port %0d rd_valid %b, expected %b", p, rd.rd_valid[p], use_port[p]));
          end
          if (use_port[p]) begin
            offset = int'(at[p]);
            in_flight--;
            expect_parity(corrupted, p, offset);
            for (int t = 0; t < S; t++) got[t*w+offset] = rd.rd_llr[p][t];
          end else if (rd.rd_parity_err[p] !== 1'b0) begin
            fail($sformatf("port %0d parity error without a read", p));
          end
        end
      end

      // Issue the next clock
      use_port = '0;
      at = '0;
      if (next < w) begin
        case ($urandom_range(
            5
        ))
          0: begin
            use_port[PORT_B] = 1'b1;
            at[PORT_B] = W_W'(next);
            use_port[0] = next + 1 < w;
            at[0] = W_W'(next + 1);
          end
          1: begin
            use_port[0] = 1'b1;
            at[0] = W_W'(next);
          end
          2: begin
            use_port[PORT_B] = 1'b1;
            at[PORT_B] = W_W'(next);
          end
          3: ;
          default: begin
            use_port[0] = 1'b1;
            at[0] = W_W'(next);
            use_port[PORT_B] = next + 1 < w;
            at[PORT_B] = W_W'(next + 1);
          end
        endcase
      end
      for (int p = 0; p < STEPS; p++) begin
        rd.rd_en[p] = use_port[p];
        rd.rd_offset[p] = at[p];
        if (use_port[p]) begin
          next++;
          in_flight++;
        end
      end
      used.push_back(use_port);
      offsets.push_back(at);
      @(negedge clk);
    end
    rd.rd_en = '0;
  endtask

  // N and W to read a frame with: the N of the expected frame record (its own slot copy, which a
  // record naming another slot fails in check_fields), else the copy of the slot and generation that
  // the record names, else the initial N
  function automatic void frame_length(frame_rec_t rec, output int unsigned n, output int unsigned w);
    int unsigned idx;
    idx = received;
    n = p_n;
    w = p_w;
    if (p_trials == 0 && idx < exp_loss.size() && !exp_loss[idx]) begin
      n = exp_n[idx];
      w = n / S;
      return;
    end
    for (int i = 0; i < change_at.size(); i++) begin
      if (int'(rec.slot) == change_slot[i] && int'(rec.generation) == change_gen[i]) begin
        n = change_n[i];
        w = change_w[i];
      end
    end
  endfunction

  // Decoder-side consumer: wait, read the whole head frame, release it
  task automatic consume();
    frame_rec_t rec;
    llr_t got[$];
    int unsigned wait_cycles;
    logic signed [15:0] slip;
    bit corrupted;
    int unsigned rec_n;
    int unsigned rec_w;
    forever begin
      @(negedge clk);
      if (!rst_n || !rd.rec_valid) continue;
      rec = rd.rec;
      wait_cycles = p_delay + (p_jitter != 0 ? $urandom_range(p_jitter) : 0);
      for (int i = 0; i < wait_cycles && rst_n; i++) @(negedge clk);
      if (!rst_n) continue;
      // Read the frame with the N and W of its slot copy
      if (!resetting && armed) check_fields(rec);
      frame_length(rec, rec_n, rec_w);
      got.delete();
      for (int i = 0; i < rec_n; i++) got.push_back('0);

      // Corrupt the parity of the chosen frame before it is read
      corrupted = !rec.loss && !resetting && armed && received == p_parity_record;
      if (corrupted) begin
        flip_parity(rd.rec_buffer, p_parity_word,
                    (S'(1) << PARITY_LOW_BANK) | (S'(1) << PARITY_HIGH_BANK));
        flip_parity(rd.rec_buffer, p_parity_word + PARITY_SECOND_WORD, S'(1) << PARITY_HIGH_BANK);
      end

      if (!rec.loss) begin
        if (STEPS > 1) read_two_ports(corrupted, rec_w, got);
        else read_one_port(corrupted, rec_w, got);
      end
      if (!rst_n) continue;
      rd.rec_pop = 1'b1;
      @(negedge clk);
      rd.rec_pop = 1'b0;
      if (!resetting && armed) begin
        check_record(rec, got);
        received++;
        last_record_cycle = int'(cycle);
        slip = rec.slip;
        if (received % 100 == 0 || (p_trials == 0)) begin
          $display("[%0t] record %0d: loss %0d inverted %0d flywheel %0d slip %0d", $time,
                   received - 1, rec.loss, rec.inverted, rec.flywheel, slip);
        end
      end
    end
  endtask

  // Reset in mid-stream once channel A has sent the given number of symbols
  task automatic mid_reset();
    wait (sent[CH_A] == p_reset_at);
    @(negedge clk);
    $display("[%0t] reset asserted after %0d symbols", $time, p_reset_at);
    resetting = 1'b1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    resetting = 1'b0;
    received = 0;
    armed = 1'b1;
  endtask

  // Change the receive configuration at the given points of the stream, with the receive path
  // disabled around the change (RX_SLOT is written only while RX_ENABLE is 0)
  task automatic cfg_changes();
    for (int i = 0; i < change_at.size(); i++) begin
      wait (sent[CH_A] >= change_at[i]);
      if (sent[CH_A] != change_at[i])
        fail($sformatf("change %0d: at %0d pairs, expected %0d", i, sent[CH_A], change_at[i]));
      cfg.rx_enable = 1'b0;
      paused = 1'b1;
      repeat (10) @(negedge clk);
      $display("[%0t] after %0d pairs: receive slot %0d generation %0d N = %0d W = %0d", $time,
               sent[CH_A], change_slot[i], change_gen[i], change_n[i], change_w[i]);
      cfg.rx_slot = SLOT_W'(change_slot[i]);
      cfg.rx_generation = GEN_W'(change_gen[i]);
      cfg.rx_n = N_W'(change_n[i]);
      cfg.rx_w = W_W'(change_w[i]);
      repeat (10) @(negedge clk);
      paused = 1'b0;
      cfg.rx_enable = 1'b1;
      changes_done++;
    end
  endtask

  // Take the receive path down for a while: first the enable, then the slot
  task automatic pauses();
    for (int i = 0; i < 4; i++) begin
      repeat ($urandom_range(1500, 500)) @(negedge clk);
      if (i % 2 == 0) $display("[%0t] rx_enable low for 40 cycles", $time);
      else $display("[%0t] rx_slot_valid low for 40 cycles", $time);
      if (i % 2 == 0) cfg.rx_enable = 1'b0;
      else cfg.rx_slot_valid = 1'b0;
      paused = 1'b1;
      repeat (40) @(negedge clk);
      paused = 1'b0;
      cfg.rx_enable = 1'b1;
      cfg.rx_slot_valid = 1'b1;
    end
  endtask

  // Check the reset rules of the stream ports
  always @(posedge clk) begin
    cycle++;
    if (rst_n && !rst_n_q && s_tvalid[CH_A]) begin
      first_cycle_checks++;
      if (!s_tready[CH_A]) fail("no transfer in the first cycle after reset");
    end
    if (rst_n && s_tvalid[CH_A] && !s_tready[CH_A]) stall_cycles++;

    // Check the flopped events are quiet in reset
    if (reset_q) begin
      reset_event_checks++;
      if (cfg.ev_frame || cfg.ev_flywheel || cfg.ev_slip || cfg.ev_loss || cfg.ev_inverted ||
          cfg.ev_deskew)
        fail($sformatf(
             "event pulse in reset: frame %0d flywheel %0d slip %0d loss %0d inverted %0d deskew %0d",
             cfg.ev_frame,
             cfg.ev_flywheel,
             cfg.ev_slip,
             cfg.ev_loss,
             cfg.ev_inverted,
             cfg.ev_deskew
             ));
    end

    if (paused) begin
      pause_checks++;
      if (s_tready[CH_A] || s_tready[CH_B]) fail("symbol taken while the receive path is disabled");
    end
    if (rst_n && !frame.ready && u_frame_sync.u_writer.state == u_frame_sync.u_writer.WR_MARK)
      straddle_cycles++;
    ev_count[0] += int'(cfg.ev_frame);
    ev_count[1] += int'(cfg.ev_flywheel);
    ev_count[2] += int'(cfg.ev_slip);
    ev_count[3] += int'(cfg.ev_loss);
    ev_count[4] += int'(cfg.ev_inverted);
    ev_count[5] += int'(cfg.ev_deskew);
    ev_count[6] += int'(cfg.ev_overflow);

    // Count every start of a hold-back of the symbol stream
    if (rst_n && cfg.rx_enable && !sym.ready && !holding_q) exp_overflow_events++;
    if (rst_n && cfg.ev_overflow) overflow_events++;
    holding_q <= rst_n && cfg.rx_enable && !sym.ready;
  end

  // Report the slip trials
  function automatic int unsigned trial_result();
    int unsigned good = 0;
    for (int t = 0; t < p_trials; t++) begin
      int unsigned k = 3 * t + 1;
      if (matched[k-1] && matched[k+1] && !loss_before[k] && !loss_before[k+1]) good++;
    end
    return good;
  endfunction

  initial begin
    int unsigned max_cycles;
    int unsigned good;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=<dir>");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Make the streams and expected records of this case
    if ($value$plusargs("case=%s", case_name)) begin
      string command;
      command = $sformatf(
          "python3 dv/rx/gen_frames.py --case %s --build %s --seed %0d --out %s",
          case_name,
          (S == S_LARGE) ? "large" : "small",
          seed,
          out_dir
      );
      $display("[%0t] %s", $time, command);
      if ($system(command) != 0) begin
        $display("FAIL: stream generation failed");
        $fatal(1, "gen_frames.py failed");
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      s_tvalid[c] = 1'b0;
      s_tdata[c] = '0;
      s_tuser[c] = '0;
      sent[c] = 0;
      source_done[c] = 1'b0;
    end
    rd.rec_pop = 1'b0;
    rd.rd_en = '0;
    rd.rd_offset = '0;
    cfg.rx_enable = 1'b1;
    cfg.rx_slot_valid = 1'b1;
    errors = 0;
    received = 0;
    reset_event_checks = 0;
    cycle = 0;
    garbage = 0;
    match_ptr = 0;
    resetting = 1'b0;
    straddle_cycles = 0;
    paused = 1'b0;
    pause_checks = 0;
    p_pause = 0;
    p_parity_record = 32'hFFFF_FFFF;
    p_parity_word = 0;
    exp_overflow_events = 0;
    overflow_events = 0;
    holding_q = 1'b0;
    parity_reads = 0;
    changes_done = 0;
    load_case();
    armed = (p_reset_at == 32'hFFFF_FFFF);
    max_cycles = p_symbols * 6 + (p_delay + p_jitter + p_n) * (exp_loss.size() + 4) + 100000;

    fork
      run_source(CH_A);
      run_source(CH_B);
      consume();
      if (p_reset_at != 32'hFFFF_FFFF) mid_reset();
      if (p_pause != 0) pauses();
      if (change_at.size() != 0) cfg_changes();
    join_none

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0t] reset released, streaming", $time);

    // Run until every record is in, or the sources are drained
    fork
      begin
        if (p_trials == 0) begin
          wait (received >= exp_loss.size());
          repeat (DRAIN_CYCLES) @(negedge clk);
        end else begin
          wait (source_done[CH_A] || source_done[CH_B]);
          do @(negedge clk); while (cycle < 64'(last_record_cycle + DRAIN_CYCLES));
        end
      end
      begin
        repeat (max_cycles) @(negedge clk);
        fail($sformatf(
             "watchdog: %0d cycles, %0d of %0d records", max_cycles, received, exp_loss.size()));
      end
    join_any

    $display(
        "rsc_rx_tb: %0d records, events frame %0d flywheel %0d slip %0d loss %0d inverted %0d deskew %0d overflow %0d",
        received, ev_count[0], ev_count[1], ev_count[2], ev_count[3], ev_count[4], ev_count[5],
        ev_count[6]);
    $display("rsc_rx_tb: %0d cycles, %0d source stall cycles, %0d first-cycle checks", cycle,
             stall_cycles, first_cycle_checks);
    $display("rsc_rx_tb: %0d cycles waiting for a buffer inside a marker", straddle_cycles);
    $display("rsc_rx_tb: %0d cycles checked for quiet events in reset", reset_event_checks);
    if (first_cycle_checks == 0) fail("no transfer was offered in the first cycle after reset");
    if (reset_event_checks == 0) fail("no cycle was checked for quiet events in reset");
    if (p_delay >= 1000 && ev_count[6] == 0) fail("the store never applied back-pressure");
    if (p_jitter != 0 && straddle_cycles == 0) fail("no marker straddled a buffer swap");
    if (p_pause != 0 && pause_checks == 0) fail("the receive path was never disabled");
    if (changes_done != change_at.size())
      fail($sformatf("%0d of %0d receive configuration changes applied", changes_done,
                     change_at.size()));
    if (p_parity_record != 32'hFFFF_FFFF && parity_reads != 2)
      fail($sformatf("%0d reads with a parity error, expected 2", parity_reads));
    if (overflow_events != exp_overflow_events)
      fail($sformatf(
           "%0d overflow events, expected %0d starts of a hold-back",
           overflow_events,
           exp_overflow_events
           ));
    if (p_trials != 0) begin
      good = trial_result();
      $display(
          "sync_slip: relocked at the next marker in %0d of %0d trials (%0d.%02d %%), %0d unmatched frames",
          good, p_trials, good * 100 / p_trials, (good * 10000 / p_trials) % 100, garbage);
      if (good * 100 < p_trials * 99) fail("sync recovery below 99 %");
    end else if (received < exp_loss.size() && errors == 0) begin
      fail($sformatf("%0d of %0d records received", received, exp_loss.size()));
    end

    // Compare the event counts with the expected records, unless a reset cut the stream
    if (p_trials == 0 && p_reset_at == 32'hFFFF_FFFF) begin
      exp_flywheel_events = 0;
      exp_loss_events = 0;
      for (int i = 0; i < exp_loss.size(); i++) begin
        if (exp_loss[i]) exp_loss_events++;
        else if (exp_flywheel[i]) exp_flywheel_events++;
      end
      $display("rsc_rx_tb: expected events flywheel %0d loss %0d", exp_flywheel_events,
               exp_loss_events);
      if (ev_count[1] != exp_flywheel_events)
        fail($sformatf("%0d flywheel events, expected %0d", ev_count[1], exp_flywheel_events));
      if (ev_count[3] != exp_loss_events)
        fail($sformatf("%0d loss events, expected %0d", ev_count[3], exp_loss_events));
    end
    if (errors == 0) begin
      $display("PASS rsc_rx_tb %s", out_dir);
    end else begin
      $display("FAIL rsc_rx_tb %s: %0d errors", out_dir, errors);
      $fatal(1, "rsc_rx_tb failed");
    end
    $finish;
  end

endmodule
