// Metric manager formal harness

module rsc_metric_manager_fh
  import rsc_pkg::*;
#(
    parameter int unsigned NU_LOW  = 1,
    parameter int unsigned NU_HIGH = 2,
    parameter int unsigned STEPS   = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input siso_mode_e             mode,
    input trellis_t               table_in,
    input logic       [STEPS-1:0] step_valid,
    input logic       [STEPS-1:0] step_first,
    input logic       [STEPS-1:0] step_known_start,
    input logic       [STEPS-1:0] step_last,
    input logic                   step_flush,
    input llr_t       [STEPS-1:0] step_llr_a,
    input llr_t       [STEPS-1:0] step_llr_b
);

  localparam llr_t LLR_FORBIDDEN = llr_t'(-LLR_MAX - 1);

  // Hold reset in the first clock
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Tie nu to a constant when the task fixes it, so that the states outside the trellis drop out
  logic [NU_W-1:0] nu;

  assign nu = (NU_LOW == NU_HIGH) ? NU_W'(NU_LOW) : table_in.nu;

  // Use tables of 2^NU_LOW to 2^NU_HIGH states, changed with the mode only between windows, as the
  // decoder changes them between halves. No step is in the first two stages at a change, and the
  // next step starts a window.
  trellis_t   table_prev;
  siso_mode_e mode_prev;
  logic       table_changed;
  logic       step_valid_q;
  logic       change_pending = 1'b0;
  logic       leading_first;

  assign table_changed = started && (table_in != table_prev || mode != mode_prev);

  always_comb begin
    leading_first = 1'b0;
    for (int s = STEPS - 1; s >= 0; s--) begin
      if (step_valid[s]) leading_first = step_first[s];
    end
  end

  always_ff @(posedge clk) begin
    table_prev   <= table_in;
    mode_prev    <= mode;
    step_valid_q <= |step_valid;
    if (|step_valid) begin
      change_pending <= 1'b0;
    end else if (table_changed) begin
      change_pending <= 1'b1;
    end
  end

  always_comb begin
    assume (table_in.valid);
    assume (table_in.nu >= NU_W'(NU_LOW) && table_in.nu <= NU_W'(NU_HIGH));
    if (table_changed) assume (!(|step_valid) && !step_valid_q);
    if (change_pending && |step_valid) assume (leading_first);
  end

  // Keep branch LLRs inside +-31
  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      assume (step_llr_a[s] != LLR_FORBIDDEN);
      assume (step_llr_b[s] != LLR_FORBIDDEN);
    end
  end

  logic [STEPS-1:0] xchg_step;
  logic [STEPS-1:0] xchg_flush;
  logic [STEPS-1:0] xchg_first;
  logic [STEPS-1:0][M_MAX-1:0] xchg_win;
  rel_t [STEPS-1:0][M_MAX-1:0] xchg_delta;
  logic [STEPS-1:0] read_valid;
  state_t [STEPS-1:0] read_state;

  rsc_metric_manager #(
      .STEPS(STEPS)
  ) u_metric_manager (
      .clk             (clk),
      .rst_n           (rst_n),
      .siso_mode       (mode),
      .siso_nu         (nu),
      .siso_tie_pred1  (table_in.tie_pred1),
      .siso_lab_m      (table_in.lab_m),
      .siso_lab_c      (table_in.lab_c),
      .siso_valid      (step_valid),
      .siso_first      (step_first),
      .siso_known_start(step_known_start),
      .siso_last       (step_last),
      .siso_flush      (step_flush),
      .siso_llr_a      (step_llr_a),
      .siso_llr_b      (step_llr_b),
      .xchg_step       (xchg_step),
      .xchg_flush      (xchg_flush),
      .xchg_first      (xchg_first),
      .xchg_win        (xchg_win),
      .xchg_delta      (xchg_delta),
      .read_valid      (read_valid),
      .read_state      (read_state)
  );

endmodule
