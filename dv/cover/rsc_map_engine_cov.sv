// Max-log-MAP engine cover points

module rsc_map_engine_cov
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic kill,
    input logic drop,
    input logic step_valid,
    input logic step_take,
    input logic step_end,
    input logic stream_open,
    input logic stream_ended,
    input logic [MAP_COUNT_W-MAP_OFFSET_W-1:0] period,
    input logic [MAP_OFFSET_W-1:0] offset,
    input logic acquire_valid,
    input logic acquire_from_end,
    input logic backward_valid,
    input logic backward_init,
    input map_start_e backward_start
);

  localparam logic [MAP_OFFSET_W-1:0] OFFSET_LAST = '1;

  logic bubble;
  logic draining;
  logic stream_end;
  logic acquire_start;
  logic backward_end;

  assign bubble = stream_open && !stream_ended && !step_valid && offset != '0;
  assign draining = stream_open && stream_ended;
  assign stream_end = step_take && step_end;
  assign acquire_start = acquire_valid && !drop && (acquire_from_end || offset == '0);
  assign backward_end = backward_valid && backward_init && backward_start != MAP_START_HANDOVER;

  // Last window of 1, 2 to 31 and 32 steps
  c_last_window_1 :
  cover property (@(posedge clk) disable iff (!rst_n) stream_end && offset == '0);
  c_last_window_2_31 :
  cover property (@(posedge clk) disable iff (!rst_n)
    stream_end && offset != '0 && offset != OFFSET_LAST);
  c_last_window_32 :
  cover property (@(posedge clk) disable iff (!rst_n) stream_end && offset == OFFSET_LAST);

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
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_first && !kill && draining);

endmodule

bind rsc_map_engine rsc_map_engine_cov u_rsc_map_engine_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (siso.in_valid),
    .in_first        (siso.in_first),
    .kill            (siso.kill),
    .drop            (drop),
    .step_valid      (step_valid),
    .step_take       (step_take),
    .step_end        (step.stream_end),
    .stream_open     (stream_open),
    .stream_ended    (stream_ended),
    .period          (period),
    .offset          (offset),
    .acquire_valid   (acquire_valid),
    .acquire_from_end(acquire_step.stream_end),
    .backward_valid  (backward_pass.valid),
    .backward_init   (backward_pass.init),
    .backward_start  (backward_pass.start)
);
