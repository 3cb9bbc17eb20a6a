// Max-log-MAP engine cover points

module rsc_map_engine_cov
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input siso_mode_e mode,
    input logic [STEPS-1:0] in_valid,
    input logic [STEPS-1:0] in_first,
    input logic kill,
    input logic drop,
    input logic [STEPS-1:0] step_valid,
    input logic [STEPS-1:0] step_take,
    input map_step_t [STEPS-1:0] step,
    input logic [STEPS-1:0][MAP_COUNT_W-1:0] step_position,
    input logic stream_open,
    input logic stream_ended,
    input logic [MAP_COUNT_W-MAP_OFFSET_W-1:0] period,
    input logic [MAP_OFFSET_W-$clog2(STEPS)-1:0] offset,
    input logic [STEPS-1:0] acquire_valid,
    input logic acquire_from_end,
    input logic [STEPS-1:0] backward_valid,
    input logic backward_init,
    input map_start_e backward_start,
    input logic llr_first_valid,
    input logic llr_last_valid,
    input logic [2:0][MAP_LLR_W-1:0] llr_first,
    input logic [2:0][MAP_LLR_W-1:0] llr_last
);

  localparam logic [MAP_OFFSET_W-1:0] OFFSET_LAST = '1;

  logic [STEPS-1:0] step_end;
  logic [STEPS-1:0] step_known;

  always_comb begin
    for (int slot = 0; slot < STEPS; slot++) begin
      step_end[slot]   = step[slot].stream_end;
      step_known[slot] = step[slot].known_start;
    end
  end

  logic bubble;
  logic draining;
  logic stream_end;
  logic [MAP_OFFSET_W-1:0] end_offset;
  logic acquire_start;
  logic backward_end;

  always_comb begin
    stream_end = 1'b0;
    end_offset = '0;
    for (int slot = 0; slot < STEPS; slot++) begin
      if (step_take[slot] && step_end[slot]) begin
        stream_end = 1'b1;
        end_offset = step_position[slot][MAP_OFFSET_W-1:0];
      end
    end
  end

  assign bubble = stream_open && !stream_ended && step_valid == '0 && offset != '0;
  assign draining = stream_open && stream_ended;
  assign acquire_start = acquire_valid[0] && !drop && (acquire_from_end || offset == '0);
  assign backward_end = |backward_valid && backward_init && backward_start != MAP_START_HANDOVER;

  // Last window of 1, 2 to 31 and 32 steps
  c_last_window_1 :
  cover property (@(posedge clk) disable iff (!rst_n) stream_end && end_offset == '0);
  c_last_window_2_31 :
  cover property (@(posedge clk) disable iff (!rst_n)
    stream_end && end_offset != '0 && end_offset != OFFSET_LAST);
  c_last_window_32 :
  cover property (@(posedge clk) disable iff (!rst_n) stream_end && end_offset == OFFSET_LAST);

  // Bubble in the middle of a period with one, two and three recursions running
  c_bubble_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) bubble && period == 1);
  c_bubble_forward :
  cover property (@(posedge clk) disable iff (!rst_n) bubble && period == 2);
  c_bubble_backward :
  cover property (@(posedge clk) disable iff (!rst_n) bubble && period >= 3);

  // Every end rule of the backward recursion and both starts of an acquisition
  c_end_state0 :
  cover property (@(posedge clk) disable iff (!rst_n) backward_end && backward_start == MAP_START_STATE0);
  c_end_equal :
  cover property (@(posedge clk) disable iff (!rst_n) backward_end && backward_start == MAP_START_EQUAL);
  c_acquire_from_end :
  cover property (@(posedge clk) disable iff (!rst_n) acquire_start && acquire_from_end);
  c_acquire_from_equal :
  cover property (@(posedge clk) disable iff (!rst_n) acquire_start && !acquire_from_end);

  // Kill and new stream while results are still owed
  c_kill_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) kill && draining);
  c_first_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) |(in_valid & in_first) && !kill && draining);

  if (STEPS > 1) begin : g_steps
    logic second_only;
    logic straddle;

    assign second_only = step_take == STEPS'(1 << (STEPS - 1)) && step_valid[0] == 1'b0;
    assign straddle = step_take[0] && step_take[STEPS-1] &&
        step_position[0][MAP_OFFSET_W-1:0] == OFFSET_LAST;

    // First-only, second-only and full clocks at the input, in both halves
    c_first_only_inner :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b01 && mode == MODE_INNER);
    c_first_only_outer :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b01 && mode == MODE_OUTER);
    c_second_only_inner :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b10 && mode == MODE_INNER);
    c_full_inner :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b11 && mode == MODE_INNER);
    c_full_outer :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid == 2'b11 && mode == MODE_OUTER);

    // Second-only clocks at a known start, in mid-stream and at the end
    c_second_only_start :
    cover property (@(posedge clk) disable iff (!rst_n) second_only && step_known[STEPS-1]);
    c_second_only_mid :
    cover property (@(posedge clk) disable iff (!rst_n)
      second_only && !step_known[STEPS-1] && !step_end[STEPS-1]);
    c_second_only_end :
    cover property (@(posedge clk) disable iff (!rst_n) second_only && step_end[STEPS-1]);

    // A clock whose steps fall into two windows, and a partial last group
    c_straddle_inner :
    cover property (@(posedge clk) disable iff (!rst_n) straddle && mode == MODE_INNER);
    c_straddle_outer :
    cover property (@(posedge clk) disable iff (!rst_n) straddle && mode == MODE_OUTER);
    c_partial_group :
    cover property (@(posedge clk) disable iff (!rst_n)
      stream_end && int'(end_offset) % STEPS != STEPS - 1);

    // Zero-difference LLR at the first and at the second step of a pair. The recursions take no
    // decision, because a tie leaves the same metric either way.
    logic llr_pair;
    logic tie_first;
    logic tie_last;

    assign llr_pair  = llr_first_valid && llr_last_valid;
    assign tie_first = llr_first[0] == '0 || llr_first[1] == '0 || llr_first[2] == '0;
    assign tie_last  = llr_last[0] == '0 || llr_last[1] == '0 || llr_last[2] == '0;

    c_llr_tie_first_inner :
    cover property (@(posedge clk) disable iff (!rst_n) llr_pair && tie_first && mode == MODE_INNER);
    c_llr_tie_first_outer :
    cover property (@(posedge clk) disable iff (!rst_n) llr_pair && tie_first && mode == MODE_OUTER);
    c_llr_tie_second_inner :
    cover property (@(posedge clk) disable iff (!rst_n) llr_pair && tie_last && mode == MODE_INNER);
    c_llr_tie_second_outer :
    cover property (@(posedge clk) disable iff (!rst_n) llr_pair && tie_last && mode == MODE_OUTER);
  end

endmodule

bind rsc_map_engine rsc_map_engine_cov #(
    .STEPS(STEPS)
) u_rsc_map_engine_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .mode            (siso.mode),
    .in_valid        (siso.in_valid),
    .in_first        (siso.in_first),
    .kill            (siso.kill),
    .drop            (drop),
    .step_valid      (step_valid),
    .step_take       (step_take),
    .step            (step),
    .step_position   (step_position),
    .stream_open     (stream_open),
    .stream_ended    (stream_ended),
    .period          (period),
    .offset          (offset),
    .acquire_valid   (acquire_valid),
    .acquire_from_end(acquire_end),
    .backward_valid  (backward_pass.valid),
    .backward_init   (backward_pass.init),
    .backward_start  (backward_pass.start),
    .llr_first_valid (g_index[0].u_llr.stage_valid[3]),
    .llr_last_valid  (g_index[STEPS-1].u_llr.stage_valid[3]),
    .llr_first       (g_index[0].u_llr.llr),
    .llr_last        (g_index[STEPS-1].u_llr.llr)
);
