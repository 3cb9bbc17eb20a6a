// Max-log-MAP recursion formal harness

module rsc_map_recursion_fh
  import rsc_pkg::*;
#(
    parameter int unsigned NU_LOW   = 1,
    parameter int unsigned NU_HIGH  = 2,
    parameter bit          BACKWARD = 1'b1,
    parameter bit          EQUAL    = 1'b1,
    parameter bit          STATE0   = 1'b1,
    parameter bit          ACQUIRED = 1'b0,
    parameter int unsigned STEPS    = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             drop,
    input siso_mode_e                       config_mode,
    input logic       [ NU_W-1:0]           config_nu,
    input logic       [M_MAX-1:0][1:0]      config_lab_m,
    input logic       [M_MAX-1:0][1:0][1:0] config_lab_c,
    input logic       [STEPS-1:0]           step_valid,
    input logic                             step_init,
    input map_start_e                       step_start,
    input llr_t       [STEPS-1:0]           step_llr_a,
    input llr_t       [STEPS-1:0]           step_llr_b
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

  // Register the trellis size as the recursions do, and constrain the registered size
  logic [NU_W-1:0] nu;

  always_ff @(posedge clk) begin
    nu <= config_nu;
  end

  // Change the trellis size only with no step in the recursions, as between two halves
  logic [NU_W-1:0] nu_prev;
  logic            nu_changed;
  logic [     1:0] step_history;

  assign nu_changed = started && nu != nu_prev;

  always_ff @(posedge clk) begin
    nu_prev <= nu;
    step_history <= {step_history[0], |step_valid};
  end

  always_comb begin
    assume (nu >= NU_W'(NU_LOW) && nu <= NU_W'(NU_HIGH));
    if (nu_changed) assume (step_valid == '0 && step_history == '0);
  end

  // Keep branch LLRs inside +-31
  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      assume (step_llr_a[step] != LLR_FORBIDDEN);
      assume (step_llr_b[step] != LLR_FORBIDDEN);
    end
  end

  // Start the recursion with an initial step after reset and after a size change, from the start
  // metrics of this task. As in the engine, a start from the acquired metrics needs an acquisition
  // in progress, a pass from equal metrics or state 0 whose initial step was taken in an earlier
  // clock, because a start from the acquired metrics subtracts no minimum.
  logic need_init;
  logic acquiring;

  always_ff @(posedge clk) begin
    if (!rst_n || nu_changed) begin
      need_init <= 1'b1;
      acquiring <= 1'b0;
    end else if (|step_valid && step_init && !drop) begin
      need_init <= 1'b0;
      acquiring <= step_start != MAP_START_HANDOVER;
    end
  end

  always_comb begin
    if (|step_valid && need_init) assume (step_init);
    if (|step_valid && step_init) begin
      assume (step_start != MAP_START_EQUAL || EQUAL);
      assume (step_start != MAP_START_STATE0 || STATE0);
      assume (step_start != MAP_START_HANDOVER || (ACQUIRED && acquiring));
      assume (step_start != 2'd3);
    end
  end

  // Run the recursion, which acquires and then continues from its own metrics in the task with
  // that start
  logic [STEPS-1:0] unused_acs;
  logic [STEPS-1:0][MAP_LABELS-1:0][LLR_W-1:0] unused_cost;
  pm_t [STEPS-1:0][M_MAX-1:0] unused_read;
  logic [STEPS-1:0][MAP_REACH_W-1:0] unused_read_reach;
  pm_t [M_MAX-1:0] unused_metric;
  logic [MAP_REACH_W-1:0] unused_reach;

  rsc_map_recursion #(
      .BACKWARD(BACKWARD),
      .STEPS   (STEPS)
  ) u_recursion (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop        (drop),
      .config_mode (config_mode),
      .config_nu   (config_nu),
      .config_lab_m(config_lab_m),
      .config_lab_c(config_lab_c),
      .step_valid  (step_valid),
      .step_init   (step_init),
      .step_start  (step_start),
      .step_llr_a  (step_llr_a),
      .step_llr_b  (step_llr_b),
      .acs_valid   (unused_acs),
      .branch_cost (unused_cost),
      .read_metric (unused_read),
      .read_reach  (unused_read_reach),
      .metric      (unused_metric),
      .reach       (unused_reach)
  );

endmodule
