// Max-log-MAP engine checker

module rsc_map_engine_chk
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input siso_mode_e mode,
    input logic [STEPS-1:0] in_valid,
    input logic [STEPS-1:0] in_first,
    input logic [STEPS-1:0] in_known_start,
    input logic [STEPS-1:0] in_last,
    input logic [STEPS-1:0] in_end,
    input logic [STEPS-1:0][SISO_TAG_W-1:0] in_tag,
    input llr_t [STEPS-1:0] in_llr_a,
    input llr_t [STEPS-1:0] in_llr_b,
    input logic kill,
    input logic busy,
    input logic [STEPS-1:0] out_valid,
    input logic [STEPS-1:0][SISO_TAG_W-1:0] out_tag,
    input logic [STEPS-1:0] step_valid,
    input logic [STEPS-1:0] step_take,
    input logic [STEPS-1:0][MAP_COUNT_W-1:0] step_position,
    input logic [MAP_COUNT_W-1:0] stream_length,
    input logic tick,
    input logic [MAP_COUNT_W-MAP_OFFSET_W-1:0] period,
    input logic [MAP_OFFSET_W-$clog2(STEPS)-1:0] offset,
    input logic [STEPS-1:0] acquire_valid,
    input logic [STEPS-1:0] forward_valid,
    input logic [STEPS-1:0] backward_valid,
    input logic [STEPS-1:0] acquire_step,
    input logic [STEPS-1:0] forward_step,
    input logic [STEPS-1:0] backward_step,
    input logic [MAP_BANKS-1:0][MAP_BANK_W-1:0] bank_role,
    input logic [STEPS-1:0] forward_acs,
    input logic [STEPS-1:0] backward_acs,
    input logic [1:0][STEPS-1:0] pair_acs,
    input logic [1:0] pair_init,
    input logic [1:0][1:0] pair_start,
    input logic [STEPS-1:0] result_valid,
    input map_alpha_t [STEPS-1:0] alpha_read,
    input logic [STEPS-1:0][MAP_REACH_W-1:0] beta_reach,
    input logic [MAP_OFFSET_W-$clog2(STEPS)-1:0] alpha_address,
    input logic [MAP_OFFSET_W-$clog2(STEPS)-1:0] output_address,
    input logic [STEPS-1:0] output_deliver
);

  localparam int unsigned PASSES = 3;
  localparam int unsigned BACKWARD_LAG = 3;
  localparam int unsigned STREAM_MAX = 1 << MAP_COUNT_W;
  localparam int unsigned STEP_SHIFT = $clog2(STEPS);
  localparam int unsigned GROUPS = MAP_WINDOW / STEPS;
  localparam int unsigned OFFSET_W = MAP_OFFSET_W - STEP_SHIFT;
  localparam int unsigned LAG = 4 * GROUPS;
  localparam int unsigned PIPELINE = 9;

  localparam llr_t LLR_NEVER = llr_t'(-LLR_MAX - 1);

  typedef logic [MAP_COUNT_W-1:0] count_t;
  typedef logic [MAP_REACH_W-1:0] reach_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  for (genvar slot = 0; slot < STEPS; slot++) begin : g_input
    a_llr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_valid[slot] |-> in_llr_a[slot] != LLR_NEVER && in_llr_b[slot] != LLR_NEVER)
    else $error("LLR of -32 at the engine input, step %0d of the clock", slot);

    // Take no step on a clock whose step valid is low
    a_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n) step_take[slot] |-> step_valid[slot])
    else $error("step %0d of the clock taken without its valid", slot);
  end

  // Follow the stream at the step interface, the earlier step of a clock first
  logic drop;
  logic stream_open;
  logic stream_ended;
  logic stream_known;
  logic stream_terminated;
  count_t length;
  count_t delivered;
  logic [SISO_TAG_W-1:0] tag_of[STREAM_MAX];
  logic [STEPS-1:0] step_in_stream;
  logic [STEPS-1:0] step_stray;
  count_t [STEPS-1:0] in_position;
  logic any_first;
  logic first_phase;
  logic ended_after;
  count_t length_after;

  assign drop = kill || |(in_valid & in_first);

  always_comb begin
    int   first_slot;
    logic open;

    any_first  = 1'b0;
    first_slot = 0;
    for (int slot = 0; slot < STEPS; slot++) begin
      if (in_valid[slot] && in_first[slot]) begin
        any_first  = 1'b1;
        first_slot = slot;
      end
    end
    first_phase = first_slot != 0;
    open = stream_open && !stream_ended;
    ended_after = stream_ended;
    length_after = length;
    if (any_first) begin
      open = 1'b1;
      ended_after = 1'b0;
      length_after = '0;
    end
    for (int slot = 0; slot < STEPS; slot++) begin
      step_in_stream[slot] = in_valid[slot] && !kill && open && (!any_first || slot >= first_slot);
      step_stray[slot] = in_valid[slot] && !kill && !step_in_stream[slot] &&
          !(any_first && slot < first_slot);
      in_position[slot] = length_after;
      if (step_in_stream[slot]) begin
        length_after = length_after + count_t'(1);
        if (in_end[slot]) begin
          open = 1'b0;
          ended_after = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      stream_open <= 1'b0;
    end else if (any_first) begin
      stream_open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < STEPS; slot++) begin
      if (step_in_stream[slot]) begin
        tag_of[in_position[slot]] <= in_tag[slot];
        if (in_first[slot]) begin
          stream_known <= in_known_start[slot];
        end
        if (in_end[slot]) begin
          stream_terminated <= in_last[slot] && mode == MODE_OUTER;
        end
      end
    end
    if (|step_in_stream) begin
      length <= length_after;
      stream_ended <= ended_after;
    end
  end

  a_step_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) step_stray == '0)
  else $error("step %b outside a stream without in_first", step_stray);

  // Check the stream length that the engine keeps
  a_stream_length :
  assert property (@(posedge clk) disable iff (!rst_n) |step_take |=> stream_length == $past(
      length
  ))
  else $error("engine stream length %0d, %0d steps taken", stream_length, $past(length));

  // Check the results against the stream in step order
  count_t [STEPS:0] result_position;

  always_comb begin
    result_position[0] = delivered;
    for (int slot = 0; slot < STEPS; slot++) begin
      result_position[slot+1] = result_position[slot] + count_t'(out_valid[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (drop) begin
      delivered <= '0;
    end else begin
      delivered <= result_position[STEPS];
    end
  end

  for (genvar slot = 0; slot < STEPS; slot++) begin : g_result
    a_result_in_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[slot] |-> stream_open && result_position[slot] < length)
    else $error("result %0d of the clock without an undelivered step of the stream", slot);

    a_result_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[slot] && stream_open && result_position[slot] < length |->
        out_tag[slot] == tag_of[result_position[slot]])
    else
      $error(
          "result tag %h in place of step %0d tag %h",
          out_tag[slot],
          result_position[slot],
          tag_of[result_position[slot]]
      );
  end

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy == (stream_open && (!stream_ended || delivered < length)))
  else $error("busy %0d with %0d of %0d steps delivered", busy, delivered, length);

  // Check that each group of results leaves 4L steps of ticks and the fixed pipeline after its
  // group. A tick comes with the last step of a group, with an end step that has a later slot of
  // its clock free, and on every clock after the stream end.
  count_t ticks;
  logic ticking;
  logic advance;
  logic final_advance;
  logic [STEPS-1:0] due_now;
  logic [PIPELINE-1:0][STEPS-1:0] due;

  always_comb begin
    advance = !kill && ticking && stream_ended && !any_first;
    for (int slot = 0; slot < STEPS; slot++) begin
      if (step_in_stream[slot] && ((int'(in_position[slot]) % STEPS) == STEPS - 1 ||
          (in_end[slot] && slot + 1 < STEPS))) begin
        advance = 1'b1;
      end
    end
  end

  assign final_advance = advance && !any_first && stream_ended &&
      ticks == (length + count_t'(STEPS - 1)) / STEPS + count_t'(LAG - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      ticking <= 1'b0;
    end else if (any_first) begin
      ticking <= 1'b1;
    end else if (final_advance) begin
      ticking <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (any_first) begin
      ticks <= advance ? count_t'(1) : '0;
    end else if (advance) begin
      ticks <= ticks + count_t'(1);
    end
  end

  always_comb begin
    for (int slot = 0; slot < STEPS; slot++) begin
      due_now[slot] = advance && !any_first && ticks >= count_t'(LAG) &&
          (ticks - count_t'(LAG)) * STEPS + count_t'(slot) < length;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      due <= '0;
    end else begin
      due <= {due[PIPELINE-2:0], due_now};
    end
  end

  // Give each result the slot of its step. A group of a stream that began on the second step of
  // a clock leaves its first result at once and its second one clock later, and every group of
  // another stream leaves one clock later.
  logic [STEPS-1:0] due_slot;

  if (STEPS == 1) begin : g_due_direct
    assign due_slot = due[PIPELINE-1];
  end else begin : g_due_align
    logic stream_phase;
    logic [STEPS-1:0] due_held;

    always_ff @(posedge clk) begin
      if (any_first && !kill) begin
        stream_phase <= first_phase;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || drop) begin
        due_held <= '0;
      end else begin
        due_held <= due[PIPELINE-1];
      end
    end

    assign due_slot = stream_phase ? {due[PIPELINE-1][0], due_held[1]} : due_held;
  end

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == due_slot)
  else $error("results %b where %b were due", out_valid, due_slot);

  a_tick :
  assert property (@(posedge clk) disable iff (!rst_n) tick == $past(advance))
  else $error("engine tick %0d where the stream gives %0d", tick, $past(advance));

  // Check that a recursion steps only two clocks after a tick and never after a drop, because
  // a bubble stops every recursion and a kill or a new stream drops the earlier one at once
  logic [3:1] advance_line;
  logic [2:1] drop_line;

  always_ff @(posedge clk) begin
    advance_line <= {advance_line[2:1], advance};
    drop_line <= {drop_line[1], drop};
  end

  a_recursion_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
    |{acquire_step, forward_step, backward_step} |-> advance_line[2] && !drop_line[1])
  else
    $error(
        "recursion step (acquisition %b, forward %b, backward %b) without an advance",
        acquire_step,
        forward_step,
        backward_step
    );

  // Check that every pass reads the step it works on from its bank, which the stream wrote
  // there and no later step has overwritten
  count_t written_step[MAP_BANKS][STEPS][GROUPS];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < STEPS; slot++) begin
      if (step_take[slot]) begin
        written_step[int'(step_position[slot][MAP_OFFSET_W+:MAP_BANK_W])]
            [int'(step_position[slot][MAP_OFFSET_W-1:0]) % STEPS]
            [int'(step_position[slot][MAP_OFFSET_W-1:0]) / STEPS] <= step_position[slot];
      end
    end
  end

  logic [PASSES-1:0][STEPS-1:0] pass_read;
  logic [PASSES-1:0][MAP_BANK_W-1:0] pass_lag;
  logic [PASSES-1:0] pass_reverse;

  assign pass_read = {backward_valid, forward_valid, acquire_valid};
  assign pass_lag = {MAP_BANK_W'(BACKWARD_LAG), MAP_BANK_W'(2), MAP_BANK_W'(1)};
  assign pass_reverse = 3'b101;

  for (genvar pass = 0; pass < PASSES; pass++) begin : g_pass
    logic [MAP_BANK_W-1:0] bank;
    offset_t group_offset;
    count_t group_start;

    assign bank = period[MAP_BANK_W-1:0] - pass_lag[pass];
    assign group_offset = pass_reverse[pass] ? ~offset : offset;
    assign group_start = count_t'({period - (MAP_COUNT_W - MAP_OFFSET_W)'(pass_lag[pass]), group_offset}) *
        STEPS;

    a_bank_role :
    assert property (@(posedge clk) disable iff (!rst_n)
      |pass_read[pass] |-> bank_role[bank] == pass_lag[pass])
    else $error("pass %0d reads a bank in another role", pass);

    for (genvar index = 0; index < STEPS; index++) begin : g_index
      a_bank_step :
      assert property (@(posedge clk) disable iff (!rst_n)
        pass_read[pass][index] |->
          written_step[bank][index][group_offset] == group_start + count_t'(index))
      else
        $error(
            "pass %0d reads step %0d from bank %0d, step %0d expected",
            pass,
            written_step[bank][index][group_offset],
            bank,
            group_start + count_t'(index)
        );
    end
  end

  // Check that every buffer entry read was written in this stream
  logic [STEPS-1:0][GROUPS-1:0] alpha_written;
  logic [STEPS-1:0][GROUPS-1:0] output_written;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      alpha_written  <= '0;
      output_written <= '0;
    end else begin
      for (int index = 0; index < STEPS; index++) begin
        if (forward_acs[index]) begin
          alpha_written[index][alpha_address] <= 1'b1;
        end
        if (result_valid[index]) begin
          output_written[index][output_address] <= 1'b1;
        end
      end
    end
  end

  // Check the flags of each backward step against its place in the stream. Index k of a group is
  // step STEPS - 1 - k of the backward recursion.
  count_t backward_group;
  count_t [2:1] backward_line;

  assign backward_group = count_t'({period - (MAP_COUNT_W - MAP_OFFSET_W)'(BACKWARD_LAG), ~offset});

  always_ff @(posedge clk) begin
    backward_line <= {backward_line[1], backward_group};
  end

  for (genvar index = 0; index < STEPS; index++) begin : g_index
    localparam int unsigned ORDER = STEPS - 1 - index;

    count_t backward_position;
    reach_t alpha_expected;
    reach_t beta_expected;
    count_t to_end;

    assign backward_position = backward_line[2] * STEPS + count_t'(index);

    always_comb begin
      alpha_expected = reach_t'(NU_MAX);
      if (stream_known && backward_position < count_t'(NU_MAX)) begin
        alpha_expected = reach_t'(backward_position);
      end
      to_end = length - backward_position - count_t'(1);
      beta_expected = reach_t'(NU_MAX);
      if (stream_ended && stream_terminated && to_end < count_t'(NU_MAX)) begin
        beta_expected = reach_t'(to_end);
      end
    end

    a_alpha_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      backward_acs[ORDER] |-> alpha_written[index][alpha_address])
    else
      $error("alpha buffer entry %0d.%0d read before this stream wrote it", index, alpha_address);

    a_output_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      output_deliver[index] |-> output_written[index][output_address])
    else
      $error("output buffer entry %0d.%0d read before this stream wrote it", index, output_address);

    a_alpha_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      backward_acs[ORDER] |-> alpha_read[index].reach == alpha_expected)
    else
      $error(
          "alpha of step %0d flagged from %0d steps, %0d expected",
          backward_position,
          alpha_read[index].reach,
          alpha_expected
      );

    a_beta_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      backward_acs[ORDER] |-> beta_reach[ORDER] == beta_expected)
    else
      $error(
          "beta after step %0d flagged from %0d steps, %0d expected",
          backward_position,
          beta_reach[ORDER],
          beta_expected
      );
  end


  // Check that the recursion in the backward role of the period takes the backward pass and the
  // other one the acquisition, and that a start from the acquired metrics follows an acquisition
  // of the same recursion that ended at the first step of the next window
  count_t acquire_group;
  count_t [2:1] acquire_line;
  logic [2:1] parity_line;
  logic [STEPS-1:0] acquire_cost_valid;
  logic [STEPS-1:0] backward_cost_valid;
  logic [1:0] pair_acquired;
  count_t [1:0] pair_group;

  assign acquire_group = count_t'({period - (MAP_COUNT_W - MAP_OFFSET_W)'(1), ~offset});

  always_ff @(posedge clk) begin
    acquire_line <= {acquire_line[1], acquire_group};
    parity_line  <= {parity_line[1], period[0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      acquire_cost_valid  <= '0;
      backward_cost_valid <= '0;
    end else begin
      acquire_cost_valid  <= acquire_step;
      backward_cost_valid <= backward_step;
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_pair
    logic backward_role;
    logic acquired_start;

    assign backward_role = parity_line[2] == side;
    assign acquired_start = |pair_acs[side] && pair_init[side] &&
        pair_start[side] == MAP_START_HANDOVER;

    always_ff @(posedge clk) begin
      if (!rst_n || drop) begin
        pair_acquired[side] <= 1'b0;
      end else if (|pair_acs[side]) begin
        pair_acquired[side] <= !backward_role;
        if (!backward_role) begin
          pair_group[side] <= acquire_line[2];
        end
      end
    end

    a_pair_role :
    assert property (@(posedge clk) disable iff (!rst_n)
      pair_acs[side] == (backward_role ? backward_cost_valid : acquire_cost_valid))
    else
      $error(
          "recursion %0d steps %b in the %s role",
          side,
          pair_acs[side],
          backward_role ? "backward" : "acquisition"
      );

    a_acquired_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      acquired_start |->
        backward_role && pair_acquired[side] && pair_group[side] == backward_line[2] + count_t'(1))
    else
      $error(
          "recursion %0d starts group %0d, last acquired group %0d, last step an acquisition %0d",
          side,
          backward_line[2],
          pair_group[side],
          pair_acquired[side]
      );
  end

endmodule

bind rsc_map_engine rsc_map_engine_chk #(
    .STEPS(STEPS)
) u_map_engine_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mode          (siso.mode),
    .in_valid      (siso.in_valid),
    .in_first      (siso.in_first),
    .in_known_start(siso.in_known_start),
    .in_last       (siso.in_last),
    .in_end        (siso.in_end),
    .in_tag        (siso.in_tag),
    .in_llr_a      (siso.in_llr_a),
    .in_llr_b      (siso.in_llr_b),
    .kill          (siso.kill),
    .busy          (siso.busy),
    .out_valid     (siso.out_valid),
    .out_tag       (siso.out_tag),
    .step_valid    (step_valid),
    .step_take     (step_take),
    .step_position (step_position),
    .stream_length (stream_length),
    .tick          (tick),
    .period        (period),
    .offset        (offset),
    .acquire_valid (acquire_valid),
    .forward_valid (forward_valid),
    .backward_valid(backward_valid),
    .acquire_step  (acquire_pass.valid),
    .forward_step  (forward_pass.valid),
    .backward_step (backward_pass.valid),
    .bank_role     (bank_role),
    .forward_acs   (forward_acs),
    .backward_acs  (backward_acs),
    .pair_acs      (pair_acs),
    .pair_init     ({u_backward_odd.cost_init, u_backward_even.cost_init}),
    .pair_start    ({u_backward_odd.cost_start, u_backward_even.cost_start}),
    .result_valid  (result_valid),
    .alpha_read    (alpha_read),
    .beta_reach    (beta_reach),
    .alpha_address (alpha_address),
    .output_address(output_address),
    .output_deliver(line_deliver[OUTPUT_STAGE])
);
