// Max-log-MAP engine

module rsc_map_engine
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    rsc_siso_if.engine siso
);

  localparam int unsigned ROLE_ACQUIRE = 1;
  localparam int unsigned ROLE_FORWARD = 2;
  localparam int unsigned ROLE_BACKWARD = 3;
  localparam int unsigned DELIVER_LAG = 4;
  localparam int unsigned ALPHA_STAGE = 2;
  localparam int unsigned LLR_LATENCY = 5;
  localparam int unsigned OUTPUT_STAGE = ALPHA_STAGE + LLR_LATENCY;
  localparam int unsigned STEP_SHIFT = $clog2(STEPS);
  localparam int unsigned GROUPS = MAP_WINDOW / STEPS;
  localparam int unsigned GROUP_OFFSET_W = MAP_OFFSET_W - STEP_SHIFT;
  localparam int unsigned GROUP_W = MAP_COUNT_W - STEP_SHIFT;
  localparam int unsigned PERIOD_W = MAP_COUNT_W - MAP_OFFSET_W;

  typedef logic [MAP_COUNT_W-1:0] count_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic [GROUP_OFFSET_W-1:0] offset_t;

  // Index of a stream step within its group
  function automatic int unsigned group_index(logic [MAP_OFFSET_W-1:0] window_step);
    return int'(window_step) % STEPS;
  endfunction

  typedef struct packed {
    logic [STEPS-1:0] valid;
    logic init;
    map_start_e start;
    llr_t [STEPS-1:0] llr_a;
    llr_t [STEPS-1:0] llr_b;
  } pass_step_t;

  // Run on steps and drain clocks only, so the flush clocks and the rule are not used
  logic unused_flush;
  rel_rule_e unused_rule;
  logic unused_valid_table;
  assign unused_flush = siso.in_flush;
  assign unused_rule = siso.rule;
  assign unused_valid_table = siso.trellis.valid;

  // Drop the results of an earlier stream at a new stream or a kill
  logic drop;

  assign drop = siso.kill || |(siso.in_valid & siso.in_first);

  // Register the half configuration, which each recursion also registers for itself
  siso_mode_e mode;
  logic [SCALE_W-1:0] scale;
  logic [NU_W-1:0] nu;
  logic [M_MAX-1:0][1:0] lab_m;
  logic [M_MAX-1:0][1:0][1:0] lab_c;

  always_ff @(posedge clk) begin
    mode  <= siso.mode;
    scale <= siso.scale;
    nu    <= siso.trellis.nu;
    lab_m <= siso.trellis.lab_m;
    lab_c <= siso.trellis.lab_c;
  end

  // Register the step input
  logic [STEPS-1:0] step_valid;
  map_step_t [STEPS-1:0] step;

  always_ff @(posedge clk) begin
    if (!rst_n || siso.kill) begin
      step_valid <= '0;
    end else begin
      step_valid <= siso.in_valid;
    end
  end

  for (genvar slot = 0; slot < STEPS; slot++) begin : g_input
    always_ff @(posedge clk) begin
      step[slot] <= '{
          tag: siso.in_tag[slot],
          llr_a: siso.in_llr_a[slot],
          llr_b: siso.in_llr_b[slot],
          first: siso.in_first[slot],
          known_start: siso.in_known_start[slot],
          last: siso.in_last[slot],
          stream_end: siso.in_end[slot]
      };
    end
  end

  // Place the clock's steps in the stream. A step marked first drops the steps before it.
  logic stream_open;
  logic stream_ended;
  count_t stream_length;
  group_t tick_count;
  logic new_stream;
  logic new_phase;
  logic [STEPS-1:0] step_take;
  count_t [STEPS-1:0] step_position;
  count_t length_after;
  logic ended_after;

  always_comb begin
    logic in_stream;
    logic ended;
    count_t written;
    int first_slot;

    new_stream = 1'b0;
    first_slot = 0;
    for (int slot = 0; slot < STEPS; slot++) begin
      if (step_valid[slot] && step[slot].first) begin
        new_stream = 1'b1;
        first_slot = slot;
      end
    end
    new_phase = first_slot != 0;
    in_stream = new_stream || (stream_open && !stream_ended);
    ended = 1'b0;
    written = new_stream ? '0 : stream_length;
    for (int slot = 0; slot < STEPS; slot++) begin
      step_take[slot] = step_valid[slot] && in_stream && !ended && slot >= first_slot;
      step_position[slot] = written;
      if (step_take[slot]) begin
        written = written + count_t'(1);
        ended   = step[slot].stream_end;
      end
    end
    length_after = written;
    ended_after  = new_stream ? ended : stream_ended || ended;
  end

  // Tick once a group of STEPS steps is written and on every clock after the stream's end. A short
  // last group ticks with its end step where the rest of the group would have shared its clock,
  // and otherwise on the next clock, so the ticks keep the clocks of a stream without gaps.
  logic group_done;
  logic tick;
  group_t position;
  period_t period;
  offset_t offset;
  group_t stream_groups;
  logic final_tick;

  always_comb begin
    group_done = 1'b0;
    for (int slot = 0; slot < STEPS; slot++) begin
      logic group_last;

      group_last = group_index(step_position[slot][MAP_OFFSET_W-1:0]) == STEPS - 1;
      if (step_take[slot] && (group_last || (step[slot].stream_end && slot + 1 < STEPS))) begin
        group_done = 1'b1;
      end
    end
  end

  assign tick = group_done || (!new_stream && stream_open && stream_ended);
  assign position = new_stream ? '0 : tick_count;
  assign period = position[GROUP_W-1:GROUP_OFFSET_W];
  assign offset = position[GROUP_OFFSET_W-1:0];
  assign stream_groups = group_t'((stream_length + count_t'(STEPS - 1)) >> STEP_SHIFT);
  assign final_tick = tick && !new_stream && stream_ended &&
      position == stream_groups + group_t'(DELIVER_LAG * GROUPS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || siso.kill) begin
      stream_open <= 1'b0;
    end else if (new_stream) begin
      stream_open <= 1'b1;
    end else if (final_tick) begin
      stream_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      stream_length <= '0;
      stream_ended <= 1'b0;
    end else begin
      if (tick || new_stream) begin
        tick_count <= tick ? position + group_t'(1) : '0;
      end
      if (|step_take) begin
        stream_length <= length_after;
        stream_ended  <= ended_after;
      end
    end
  end

  // Place each pass by its lag behind the window being written. A pass reads only steps that this
  // stream has written, because every step below stream_length was written after the stream began.
  function automatic logic [STEPS-1:0] pass_valid(period_t lag, logic reverse);
    group_t pass_group;
    logic [STEPS-1:0] valid;

    pass_group = {period - lag, reverse ? ~offset : offset};
    for (int index = 0; index < STEPS; index++) begin
      valid[index] = tick && period >= lag &&
          (count_t'(pass_group) << STEP_SHIFT) + count_t'(index) < stream_length;
    end
    return valid;
  endfunction

  logic [STEPS-1:0] acquire_valid;
  logic [STEPS-1:0] forward_valid;
  logic [STEPS-1:0] backward_valid;
  logic [STEPS-1:0] deliver_valid;
  logic deliver_final;

  always_comb begin
    acquire_valid  = pass_valid(period_t'(ROLE_ACQUIRE), 1'b1);
    forward_valid  = pass_valid(period_t'(ROLE_FORWARD), 1'b0);
    backward_valid = pass_valid(period_t'(ROLE_BACKWARD), 1'b1);
    deliver_valid  = pass_valid(period_t'(DELIVER_LAG), 1'b0);
    deliver_final  = deliver_valid[0] && final_tick;
  end

  // Write each step into the bank of its window, at its place in the window. The steps of a clock
  // are consecutive, so each index within a group has at most one write per clock.
  logic [MAP_BANKS-1:0][MAP_BANK_W-1:0] bank_role;
  logic [STEPS-1:0] index_write;
  logic [STEPS-1:0][MAP_BANK_W-1:0] index_bank;
  offset_t [STEPS-1:0] index_address;
  map_step_t [STEPS-1:0] index_step;

  always_comb begin
    index_write   = '0;
    index_bank    = '0;
    index_address = '0;
    index_step    = step;
    for (int slot = 0; slot < STEPS; slot++) begin
      for (int index = 0; index < STEPS; index++) begin
        if (step_take[slot] && group_index(step_position[slot][MAP_OFFSET_W-1:0]) == index) begin
          index_write[index] = 1'b1;
          index_bank[index] = step_position[slot][MAP_OFFSET_W+:MAP_BANK_W];
          index_address[index] = step_position[slot][MAP_OFFSET_W-1:STEP_SHIFT];
          index_step[index] = step[slot];
        end
      end
    end
  end

  // Read each bank in the role of its window in the rotation, step order forward and reversed backward
  map_step_t [MAP_BANKS-1:0][STEPS-1:0] bank_step;

  for (genvar bank = 0; bank < MAP_BANKS; bank++) begin : g_bank
    offset_t read_address;

    assign bank_role[bank] = period[MAP_BANK_W-1:0] - MAP_BANK_W'(bank);
    assign read_address = bank_role[bank][0] ? ~offset : offset;

    for (genvar index = 0; index < STEPS; index++) begin : g_index
      rsc_map_buffer #(
          .WIDTH($bits(map_step_t)),
          .DEPTH(GROUPS)
      ) u_window_bank (
          .clk          (clk),
          .write        (index_write[index] && index_bank[index] == MAP_BANK_W'(bank)),
          .write_address(index_address[index]),
          .write_data   (index_step[index]),
          .read_address (read_address),
          .read_data    (bank_step[bank][index])
      );
    end
  end

  // Read each pass from its bank
  map_step_t [STEPS-1:0] acquire_step;
  map_step_t [STEPS-1:0] forward_step;
  map_step_t [STEPS-1:0] backward_step;

  always_comb begin
    acquire_step  = bank_step[period[MAP_BANK_W-1:0]-MAP_BANK_W'(ROLE_ACQUIRE)];
    forward_step  = bank_step[period[MAP_BANK_W-1:0]-MAP_BANK_W'(ROLE_FORWARD)];
    backward_step = bank_step[period[MAP_BANK_W-1:0]-MAP_BANK_W'(ROLE_BACKWARD)];
  end

  // A backward pass starts at the window end from the acquired metrics, or at the stream end
  function automatic map_start_e end_start(logic stream_end, logic last, map_start_e otherwise);
    if (!stream_end) begin
      return otherwise;
    end
    return (last && mode == MODE_OUTER) ? MAP_START_STATE0 : MAP_START_EQUAL;
  endfunction

  // Find the stream end among the valid steps of a backward group
  logic acquire_end;
  logic acquire_last;
  logic backward_end;
  logic backward_last;

  always_comb begin
    acquire_end   = 1'b0;
    acquire_last  = 1'b0;
    backward_end  = 1'b0;
    backward_last = 1'b0;
    for (int index = 0; index < STEPS; index++) begin
      if (acquire_valid[index] && acquire_step[index].stream_end) begin
        acquire_end  = 1'b1;
        acquire_last = acquire_step[index].last;
      end
      if (backward_valid[index] && backward_step[index].stream_end) begin
        backward_end  = 1'b1;
        backward_last = backward_step[index].last;
      end
    end
  end

  logic unused_step_fields;

  always_comb begin
    unused_step_fields = 1'b0;
    for (int index = 0; index < STEPS; index++) begin
      unused_step_fields ^= ^{
          acquire_step[index].tag,
          acquire_step[index].first,
          acquire_step[index].known_start,
          forward_step[index].tag,
          forward_step[index].last,
          forward_step[index].stream_end,
          backward_step[index].first,
          backward_step[index].known_start
      };
      if (index > 0) begin
        unused_step_fields ^= ^{forward_step[index].first, forward_step[index].known_start};
      end
    end
  end

  // Hand each recursion its steps in its own order, the backward ones from the end of the group
  pass_step_t acquire_pass;
  pass_step_t forward_pass;
  pass_step_t backward_pass;
  logic [STEPS-1:0][SISO_TAG_W-1:0] backward_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      acquire_pass.valid  <= '0;
      forward_pass.valid  <= '0;
      backward_pass.valid <= '0;
    end else begin
      acquire_pass.valid  <= {<<{acquire_valid}};
      forward_pass.valid  <= forward_valid;
      backward_pass.valid <= {<<{backward_valid}};
    end
  end

  always_ff @(posedge clk) begin
    acquire_pass.init   <= acquire_end || offset == '0;
    acquire_pass.start  <= end_start(acquire_end, acquire_last, MAP_START_EQUAL);
    forward_pass.init   <= forward_step[0].first;
    forward_pass.start  <= forward_step[0].known_start ? MAP_START_STATE0 : MAP_START_EQUAL;
    backward_pass.init  <= backward_end || offset == '0;
    backward_pass.start <= end_start(backward_end, backward_last, MAP_START_HANDOVER);
    for (int index = 0; index < STEPS; index++) begin
      acquire_pass.llr_a[STEPS-1-index] <= acquire_step[index].llr_a;
      acquire_pass.llr_b[STEPS-1-index] <= acquire_step[index].llr_b;
      forward_pass.llr_a[index] <= forward_step[index].llr_a;
      forward_pass.llr_b[index] <= forward_step[index].llr_b;
      backward_pass.llr_a[STEPS-1-index] <= backward_step[index].llr_a;
      backward_pass.llr_b[STEPS-1-index] <= backward_step[index].llr_b;
      backward_tag[index] <= backward_step[index].tag;
    end
  end

  // Carry the buffer address and the delivery beside the passes
  logic [OUTPUT_STAGE:1][STEPS-1:0] line_deliver;
  logic [OUTPUT_STAGE:1] line_final;
  offset_t [OUTPUT_STAGE:1] line_offset;
  logic [OUTPUT_STAGE:1] line_reverse;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      line_deliver <= '0;
      line_final   <= '0;
    end else begin
      line_deliver <= {line_deliver[OUTPUT_STAGE-1:1], deliver_valid};
      line_final   <= {line_final[OUTPUT_STAGE-1:1], deliver_final};
    end
  end

  always_ff @(posedge clk) begin
    line_offset  <= {line_offset[OUTPUT_STAGE-1:1], offset};
    line_reverse <= {line_reverse[OUTPUT_STAGE-1:1], period[0]};
  end

  // Run two backward recursions that swap roles every period. The one that acquires in a period
  // runs the backward pass in the next from its own stored metrics, so no metrics pass from one
  // recursion into the other's first step. u_backward_even runs the backward pass in even periods
  // and u_backward_odd in odd ones.
  logic pass_parity;
  logic result_parity;
  pass_step_t even_pass;
  pass_step_t odd_pass;

  always_ff @(posedge clk) begin
    pass_parity   <= period[0];
    result_parity <= pass_parity;
  end

  // Hand each pass to the recursion in its role
  assign even_pass = pass_parity ? acquire_pass : backward_pass;
  assign odd_pass  = pass_parity ? backward_pass : acquire_pass;

  logic [1:0][STEPS-1:0] pair_acs;
  logic [1:0][STEPS-1:0][MAP_LABELS-1:0][LLR_W-1:0] pair_cost;
  pm_t [1:0][STEPS-1:0][M_MAX-1:0] pair_read;
  logic [1:0][STEPS-1:0][MAP_REACH_W-1:0] pair_read_reach;
  pm_t [1:0][M_MAX-1:0] unused_pair_metric;
  logic [1:0][MAP_REACH_W-1:0] unused_pair_reach;

  rsc_map_recursion #(
      .BACKWARD(1'b1),
      .STEPS   (STEPS)
  ) u_backward_even (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop        (drop),
      .config_mode (siso.mode),
      .config_nu   (siso.trellis.nu),
      .config_lab_m(siso.trellis.lab_m),
      .config_lab_c(siso.trellis.lab_c),
      .step_valid  (even_pass.valid),
      .step_init   (even_pass.init),
      .step_start  (even_pass.start),
      .step_llr_a  (even_pass.llr_a),
      .step_llr_b  (even_pass.llr_b),
      .acs_valid   (pair_acs[0]),
      .branch_cost (pair_cost[0]),
      .read_metric (pair_read[0]),
      .read_reach  (pair_read_reach[0]),
      .metric      (unused_pair_metric[0]),
      .reach       (unused_pair_reach[0])
  );

  rsc_map_recursion #(
      .BACKWARD(1'b1),
      .STEPS   (STEPS)
  ) u_backward_odd (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop        (drop),
      .config_mode (siso.mode),
      .config_nu   (siso.trellis.nu),
      .config_lab_m(siso.trellis.lab_m),
      .config_lab_c(siso.trellis.lab_c),
      .step_valid  (odd_pass.valid),
      .step_init   (odd_pass.init),
      .step_start  (odd_pass.start),
      .step_llr_a  (odd_pass.llr_a),
      .step_llr_b  (odd_pass.llr_b),
      .acs_valid   (pair_acs[1]),
      .branch_cost (pair_cost[1]),
      .read_metric (pair_read[1]),
      .read_reach  (pair_read_reach[1]),
      .metric      (unused_pair_metric[1]),
      .reach       (unused_pair_reach[1])
  );

  // Take the backward results from the recursion in the backward role
  logic [STEPS-1:0] backward_acs;
  logic [STEPS-1:0][MAP_LABELS-1:0][LLR_W-1:0] backward_cost;
  pm_t [STEPS-1:0][M_MAX-1:0] beta;
  logic [STEPS-1:0][MAP_REACH_W-1:0] beta_reach;

  assign backward_acs  = pair_acs[result_parity];
  assign backward_cost = pair_cost[result_parity];
  assign beta          = pair_read[result_parity];
  assign beta_reach    = pair_read_reach[result_parity];

  // Run the forward recursion
  logic [STEPS-1:0] forward_acs;
  logic [STEPS-1:0][MAP_LABELS-1:0][LLR_W-1:0] unused_forward_cost;
  pm_t [STEPS-1:0][M_MAX-1:0] alpha_metric;
  logic [STEPS-1:0][MAP_REACH_W-1:0] alpha_reach;
  pm_t [M_MAX-1:0] unused_forward_metric;
  logic [MAP_REACH_W-1:0] unused_forward_reach;

  rsc_map_recursion #(
      .BACKWARD(1'b0),
      .STEPS   (STEPS)
  ) u_forward (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop        (drop),
      .config_mode (siso.mode),
      .config_nu   (siso.trellis.nu),
      .config_lab_m(siso.trellis.lab_m),
      .config_lab_c(siso.trellis.lab_c),
      .step_valid  (forward_pass.valid),
      .step_init   (forward_pass.init),
      .step_start  (forward_pass.start),
      .step_llr_a  (forward_pass.llr_a),
      .step_llr_b  (forward_pass.llr_b),
      .acs_valid   (forward_acs),
      .branch_cost (unused_forward_cost),
      .read_metric (alpha_metric),
      .read_reach  (alpha_reach),
      .metric      (unused_forward_metric),
      .reach       (unused_forward_reach)
  );

  // Keep the forward metrics of a window for the backward pass one window later, and form the
  // LLRs and extrinsics of each backward step. The backward recursion takes the last step of a
  // group first, so index k of the group is its step STEPS - 1 - k.
  offset_t alpha_address;
  offset_t output_address;
  logic [STEPS-1:0] result_valid;
  map_alpha_t [STEPS-1:0] alpha_read;
  map_result_t [STEPS-1:0] deliver_result;
  logic [STEPS-1:0] group_valid;
  logic [STEPS-1:0] group_final;
  map_result_t [STEPS-1:0] group_result;

  assign alpha_address  = line_reverse[ALPHA_STAGE] ? ~line_offset[ALPHA_STAGE] : line_offset[ALPHA_STAGE];
  assign output_address = line_reverse[OUTPUT_STAGE] ? ~line_offset[OUTPUT_STAGE] : line_offset[OUTPUT_STAGE];

  for (genvar index = 0; index < STEPS; index++) begin : g_index
    localparam int unsigned ORDER = STEPS - 1 - index;

    map_alpha_t alpha_write;

    assign alpha_write = '{reach: alpha_reach[index], metric: alpha_metric[index]};

    rsc_map_buffer #(
        .WIDTH($bits(map_alpha_t)),
        .DEPTH(GROUPS)
    ) u_alpha_buffer (
        .clk          (clk),
        .write        (forward_acs[index]),
        .write_address(alpha_address),
        .write_data   (alpha_write),
        .read_address (alpha_address),
        .read_data    (alpha_read[index])
    );

    logic [SISO_TAG_W-1:0] llr_tag;
    llr_t llr_prior_a;
    llr_t llr_prior_b;
    map_result_t result;

    always_ff @(posedge clk) begin
      llr_tag <= backward_tag[index];
      llr_prior_a <= backward_pass.llr_a[ORDER];
      llr_prior_b <= backward_pass.llr_b[ORDER];
    end

    rsc_map_llr u_llr (
        .clk            (clk),
        .rst_n          (rst_n),
        .drop           (drop),
        .mode           (mode),
        .scale          (scale),
        .nu             (nu),
        .lab_m          (lab_m),
        .lab_c          (lab_c),
        .step_valid     (backward_acs[ORDER]),
        .step_tag       (llr_tag),
        .step_prior_a   (llr_prior_a),
        .step_prior_b   (llr_prior_b),
        .step_cost      (backward_cost[ORDER]),
        .step_alpha     (alpha_read[index]),
        .step_beta      (beta[ORDER]),
        .step_beta_reach(beta_reach[ORDER]),
        .result_valid   (result_valid[index]),
        .result         (result)
    );

    // Turn the backward results into step order
    rsc_map_buffer #(
        .WIDTH($bits(map_result_t)),
        .DEPTH(GROUPS)
    ) u_output_buffer (
        .clk          (clk),
        .write        (result_valid[index]),
        .write_address(output_address),
        .write_data   (result),
        .read_address (output_address),
        .read_data    (deliver_result[index])
    );

    // Take the results of the oldest window, and mark the last one of the stream
    always_ff @(posedge clk) begin
      if (!rst_n || drop) begin
        group_valid[index] <= 1'b0;
        group_final[index] <= 1'b0;
      end else begin
        group_valid[index] <= line_deliver[OUTPUT_STAGE][index];
        group_final[index] <= line_final[OUTPUT_STAGE] &&
            line_deliver[OUTPUT_STAGE] >> index == STEPS'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (line_deliver[OUTPUT_STAGE][index]) begin
        group_result[index] <= deliver_result[index];
      end
    end
  end

  // Deliver each result in the slot that its step had. In a stream that began with the second
  // step of a clock every group spans two clocks, so the first result of a group leaves at once
  // and the second one clock later, and every other result waits one clock too. Every result
  // then leaves the same number of clocks after its step.
  logic [STEPS-1:0] slot_valid;
  logic [STEPS-1:0] slot_final;
  map_result_t [STEPS-1:0] slot_result;

  if (STEPS == 1) begin : g_direct
    logic unused_phase;

    assign unused_phase = new_phase;
    assign slot_valid   = group_valid;
    assign slot_final   = group_final;
    assign slot_result  = group_result;
  end else begin : g_align
    logic stream_phase;
    logic [STEPS-1:0] held_valid;
    logic [STEPS-1:0] held_final;
    map_result_t [STEPS-1:0] held_result;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stream_phase <= 1'b0;
      end else if (new_stream) begin
        stream_phase <= new_phase;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || drop) begin
        held_valid <= '0;
        held_final <= '0;
      end else begin
        held_valid <= group_valid;
        held_final <= group_final;
      end
    end

    always_ff @(posedge clk) begin
      held_result <= group_result;
    end

    assign slot_valid  = stream_phase ? {group_valid[0], held_valid[1]} : held_valid;
    assign slot_final  = stream_phase ? {group_final[0], held_final[1]} : held_final;
    assign slot_result = stream_phase ? {group_result[0], held_result[1]} : held_result;
  end

  for (genvar slot = 0; slot < STEPS; slot++) begin : g_output
    assign siso.out_valid[slot]  = slot_valid[slot];
    assign siso.out_tag[slot]    = slot_result[slot].tag;
    assign siso.out_hard_m[slot] = slot_result[slot].hard_m;
    assign siso.out_hard_c[slot] = slot_result[slot].hard_c;
    assign siso.out_ext_a[slot]  = slot_result[slot].ext_a;
    assign siso.out_ext_b[slot]  = slot_result[slot].ext_b;
  end

  // Stay busy from the first step until the last result has left
  logic out_final;

  assign out_final = |(slot_valid & slot_final);

  always_ff @(posedge clk) begin
    if (!rst_n || siso.kill) begin
      siso.busy <= 1'b0;
    end else if (|(siso.in_valid & siso.in_first)) begin
      siso.busy <= 1'b1;
    end else if (out_final) begin
      siso.busy <= 1'b0;
    end
  end

endmodule
