// Synchronizer state machine testbench

module rsc_sync_fsm_tb
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_SMALL,
    parameter int unsigned STEPS = 1
);

  localparam int PEAK = 600;
  localparam logic [SYNC_THRESH_W-1:0] ACQUIRE = 12'd400;
  localparam logic [SYNC_THRESH_W-1:0] TRACK = 12'd250;
  localparam logic [SYNC_MISS_W-1:0] MISSES = 4'd3;
  localparam int PRIME_POSITION = 4;
  localparam int FIRST_MARKER = 50;
  localparam int N_START = 136;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_GAP = 3;
  localparam int MAX_PRINT = 20;
  localparam int NO_CHANGE = 99;
  localparam longint unsigned MAX_CYCLES = 400_000;
  localparam int NUM_PULSES = 4;

  logic clk;
  longint unsigned cycle;

  rsc_tb_clock #(.MAX_CYCLES(MAX_CYCLES)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  logic rst_n = 1'b0;
  logic step = 1'b0;
  logic primed = 1'b0;
  logic signed [SYNC_CORR_W-1:0] corr = '0;
  logic rx_slot_valid = 1'b1;
  logic [SLOT_W-1:0] rx_slot;
  logic [GEN_W-1:0] rx_generation;
  logic [N_W-1:0] rx_n;
  logic [W_W-1:0] rx_w;

  sync_state_e state;
  logic tracking;
  logic period_end;
  sync_offset_t offset;
  logic frame_inverted;
  logic event_valid;
  sync_event_t event_out;
  logic ev_flywheel;
  logic ev_slip;
  logic ev_loss;
  logic ev_inverted;

  rsc_sync_fsm u_fsm (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (step),
      .primed        (primed),
      .corr          (corr),
      .thresh_acquire(ACQUIRE),
      .thresh_track  (TRACK),
      .flywheel_max  (MISSES),
      .rx_slot_valid (rx_slot_valid),
      .rx_slot       (rx_slot),
      .rx_generation (rx_generation),
      .rx_n          (rx_n),
      .rx_w          (rx_w),
      .state         (state),
      .tracking      (tracking),
      .period_end    (period_end),
      .offset        (offset),
      .frame_inverted(frame_inverted),
      .event_valid   (event_valid),
      .event_out     (event_out),
      .ev_flywheel   (ev_flywheel),
      .ev_slip       (ev_slip),
      .ev_loss       (ev_loss),
      .ev_inverted   (ev_inverted)
  );

  // Stream model, counted in positions
  int position = -1;
  int next_end = FIRST_MARKER;
  int hit_position = -1;
  int marker_slip = 0;
  int decision_position = -1;
  bit decision_in_search = 1'b0;
  bit gapped = 1'b0;
  sync_state_e expected_state = SYNC_SEARCH;

  // Configuration presented to the unit, and the copy latched at the last decision
  int config_n = N_START;
  int config_generation = 0;
  int frame_n = 0;
  int frame_generation = 0;

  // Pending configuration change
  int change_position = -1;
  int change_n = 0;
  bit change_in_gap = 1'b0;
  int gap_changes = 0;

  // Event pulses: flywheel, slip, loss, inverted
  string pulse_names[NUM_PULSES] = '{"ev_flywheel", "ev_slip", "ev_loss", "ev_inverted"};
  int pulse_clock = -10;
  bit [NUM_PULSES-1:0] pulse_expected = '0;
  bit [NUM_PULSES-1:0] pulse_seen = '0;

  // Outputs of the previous clock
  bit have_previous = 1'b0;
  bit previous_step = 1'b0;
  sync_state_e previous_state;
  logic previous_tracking;
  sync_offset_t previous_offset;
  logic previous_inverted;

  int clocks = 0;
  int decisions = 0;
  int episodes = 0;
  int errors = 0;
  string case_name;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_PRINT) $display("[%0t] ERROR: position %0d: %s", $time, position, message);
  endfunction

  function automatic int bank_length(int n);
    return n / int'(S);
  endfunction

  // Drive the receive slot's fields from the model
  function automatic void drive_config();
    rx_n = N_W'(config_n);
    rx_w = W_W'(bank_length(config_n));
    rx_generation = GEN_W'(config_generation);
  endfunction

  function automatic void apply_change();
    config_n = change_n;
    config_generation = (config_generation + 1) % (1 << GEN_W);
    drive_config();
    change_position = -1;
  endfunction

  // Compare the event of a window end with the decision rules
  function automatic void check_event();
    sync_event_t seen = event_out;
    logic signed [15:0] seen_slip = seen.slip;
    int want_slip = decision_in_search ? 0 : marker_slip;
    string problems = "";

    // Latch the configuration presented in this step
    frame_n = config_n;
    frame_generation = config_generation;

    if (seen.capture !== 1'b1) problems = {problems, " capture"};
    if (seen.loss !== 1'b0) problems = {problems, " loss"};
    if (seen.flywheel !== 1'b0) problems = {problems, " flywheel"};
    if (seen.inverted !== 1'b0) problems = {problems, " inverted"};
    if (seen_slip !== 16'(want_slip)) problems = {problems, $sformatf(" slip %0d", seen_slip)};
    if (seen.slot !== rx_slot) problems = {problems, $sformatf(" slot %0d", seen.slot)};
    if (seen.generation !== GEN_W'(frame_generation))
      problems = {problems, $sformatf(" generation %0d", seen.generation)};
    if (seen.n !== N_W'(frame_n)) problems = {problems, $sformatf(" n %0d", seen.n)};
    if (seen.w !== W_W'(bank_length(frame_n))) problems = {problems, $sformatf(" w %0d", seen.w)};
    if (problems != "")
      fail($sformatf("event at the window end, expected capture, slip %0d, slot %0d, generation %0d, n %0d, w %0d, seen:%s",
                     want_slip, rx_slot, frame_generation, frame_n, bank_length(frame_n), problems));

    // Expect the event pulses in this clock or the next
    pulse_clock = clocks;
    pulse_expected = '0;
    pulse_expected[1] = (want_slip != 0);
    pulse_seen = '0;

    expected_state = (expected_state == SYNC_SEARCH) ? SYNC_VERIFY : SYNC_LOCK;
    decisions++;
  endfunction

  // Check the outputs of one clock, after its inputs have settled
  function automatic void check_clock();
    bit decision = step && position == decision_position;
    logic [NUM_PULSES-1:0] pulses = {ev_inverted, ev_loss, ev_slip, ev_flywheel};
    clocks++;

    // Check that registered outputs hold without a step
    if (have_previous && !previous_step &&
        (state !== previous_state || tracking !== previous_tracking ||
         offset !== previous_offset || frame_inverted !== previous_inverted))
      fail($sformatf("outputs changed without a step: state %s to %s, offset %0d to %0d",
                     previous_state.name(), state.name(), previous_offset, offset));

    if (state !== expected_state)
      fail($sformatf("state %s, expected %s", state.name(), expected_state.name()));
    if (tracking !== (expected_state == SYNC_LOCK || expected_state == SYNC_FLYWHEEL))
      fail($sformatf("tracking %b in %s", tracking, expected_state.name()));
    if (frame_inverted !== 1'b0) fail("frame_inverted set with no inverted marker");

    // Check the window end
    if (event_valid !== decision)
      fail($sformatf("event_valid %b, expected %b (window end at position %0d)", event_valid,
                     decision, decision_position));
    if (period_end !== decision)
      fail($sformatf("period_end %b, expected %b (window end at position %0d)", period_end,
                     decision, decision_position));
    if (decision) check_event();

    // Match the pulses to the last window end
    for (int i = 0; i < NUM_PULSES; i++) begin
      if (pulses[i] !== 1'b0) begin
        if (pulses[i] !== 1'b1 || !pulse_expected[i] || pulse_seen[i] || clocks - pulse_clock > 1)
          fail($sformatf("%s %b, not expected", pulse_names[i], pulses[i]));
        pulse_seen[i] = 1'b1;
      end
      if (clocks == pulse_clock + 2 && pulse_expected[i] && !pulse_seen[i])
        fail($sformatf("no %s after the window end at position %0d", pulse_names[i],
                       decision_position));
    end

    have_previous = 1'b1;
    previous_step = step;
    previous_state = state;
    previous_tracking = tracking;
    previous_offset = offset;
    previous_inverted = frame_inverted;
  endfunction

  // Give one position, after a random gap when gaps are enabled
  task automatic advance();
    int gap = 0;
    int change_clock = -1;
    bit change_here = (change_position == position + 1);
    if (gapped && (change_here || $urandom_range(0, 3) == 0)) gap = $urandom_range(1, MAX_GAP);

    // Present a change in a gap clock or with the step itself
    if (change_here && change_in_gap) change_clock = $urandom_range(0, gap - 1);

    for (int g = 0; g < gap; g++) begin
      @(negedge clk);
      step = 1'b0;
      if (g == change_clock) begin
        apply_change();
        gap_changes++;
      end
      #1 check_clock();
    end

    @(negedge clk);
    step = 1'b1;
    position++;
    primed = (position >= PRIME_POSITION);

    // Hold the correlation over gap clocks, because the correlator freezes with the path
    corr = (position == hit_position) ? SYNC_CORR_W'(PEAK) : '0;
    if (change_here && change_clock < 0) apply_change();
    #1 check_clock();
  endtask

  // Run up to the window end of the next marker, hit at a slip from its expected end
  task automatic run_marker(int slip, int k, int new_n);
    int old_n = config_n;
    int end_position = next_end;
    int want_n = config_n;
    bit search = (expected_state == SYNC_SEARCH);

    // Take a pending change into this frame
    if (change_position >= 0) begin
      if (k != NO_CHANGE) $fatal(1, "testbench: change at position %0d still pending", change_position);
      want_n = change_n;
    end
    hit_position = next_end + slip;
    marker_slip = slip;
    decision_in_search = search;
    decision_position = next_end + SYNC_WINDOW;
    if (k != NO_CHANGE) begin
      change_position = decision_position + k;
      change_n = new_n;
      change_in_gap = gapped && $urandom_range(0, 1) == 1;
      if (k <= 0) want_n = new_n;
    end

    while (position < decision_position) advance();

    // Stop on a stimulus that missed its step
    if (frame_n != want_n) $fatal(1, "testbench: frame N %0d, planned %0d", frame_n, want_n);
    next_end = hit_position + frame_n + MARKER_LEN;

    if (k != NO_CHANGE || slip != 0) begin
      string timing = "every clock";
      string change = "no change";
      if (gapped) timing = "gaps";
      if (k != NO_CHANGE) change = $sformatf("N %0d to %0d at k = %0d", old_n, new_n, k);
      episodes++;
      $display("[%0t] episode %0d, %s: marker end %0d (slip %0d), %s, frame N %0d, next marker end %0d, %0d errors",
               $time, episodes, timing, end_position + slip, slip, change, frame_n, next_end, errors);
    end
  endtask

  initial begin
    int unsigned seed;
    int near_n;
    int values[6];
    int markers;

    markers = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = "rx_fsm_commit";
    void'($urandom(seed));

    // Pick the smallest N above 136 that S divides
    near_n = N_START + 4;
    while (near_n % int'(S) != 0) near_n += 4;
    values = '{near_n, N_START, 1032, 584, 560, N_START};

    rx_slot = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
    config_generation = $urandom_range(0, (1 << GEN_W) - 1);
    drive_config();
    $display("[%0t] %s: S %0d, seed %0d, slot %0d, generation %0d, N %0d", $time, case_name, S,
             seed, rx_slot, config_generation, config_n);

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Acquire and lock on the first N
    run_marker(0, NO_CHANGE, 0);
    run_marker(0, NO_CHANGE, 0);
    run_marker(0, NO_CHANGE, 0);
    markers += 3;
    $display("[%0t] locked, next marker end %0d, %0d errors", $time, next_end, errors);

    // Change N around a decision, every step or with gaps
    for (int pass = 0; pass < 2; pass++) begin
      gapped = (pass == 1);
      for (int k = -3; k <= 3; k++) begin
        foreach (values[i]) begin
          run_marker(0, k, values[i]);
          run_marker(0, NO_CHANGE, 0);
          markers += 2;
        end
      end
    end

    // Slip the marker, alone and with a change in the decision step
    for (int pass = 0; pass < 2; pass++) begin
      gapped = (pass == 1);
      run_marker(-3, NO_CHANGE, 0);
      run_marker(0, NO_CHANGE, 0);
      run_marker(5, NO_CHANGE, 0);
      run_marker(0, NO_CHANGE, 0);
      run_marker(-3, 0, near_n);
      run_marker(0, NO_CHANGE, 0);
      run_marker(5, 0, N_START);
      run_marker(0, NO_CHANGE, 0);
      markers += 8;
    end

    // Let the last pulses end
    repeat (4) advance();

    $display("[%0t] %0d window ends checked over %0d clocks, %0d episodes, %0d changes in a gap",
             $time, decisions, clocks, episodes, gap_changes);
    if (decisions != markers) fail($sformatf("%0d window ends checked, expected %0d", decisions, markers));
    if (gap_changes == 0) fail("no change was presented in a clock without a step");
    if (errors == 0) begin
      $display("PASS rsc_sync_fsm_tb %s", case_name);
    end else begin
      $display("FAIL rsc_sync_fsm_tb %s: %0d errors", case_name, errors);
      $fatal(1, "rsc_sync_fsm_tb failed");
    end
    $finish;
  end

endmodule
