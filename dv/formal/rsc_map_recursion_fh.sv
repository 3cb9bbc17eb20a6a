// Max-log-MAP recursion formal harness

module rsc_map_recursion_fh
  import rsc_pkg::*;
#(
    parameter int unsigned NU_LOW   = 1,
    parameter int unsigned NU_HIGH  = 2,
    parameter bit          BACKWARD = 1'b1,
    parameter bit          EQUAL    = 1'b1,
    parameter bit          STATE0   = 1'b1,
    parameter bit          HANDOVER = 1'b0,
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
    input llr_t       [STEPS-1:0]           step_llr_b,
    input logic       [STEPS-1:0]           acquire_valid,
    input logic                             acquire_init,
    input map_start_e                       acquire_start,
    input llr_t       [STEPS-1:0]           acquire_llr_a,
    input llr_t       [STEPS-1:0]           acquire_llr_b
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
    step_history <= {step_history[0], |step_valid || (HANDOVER && |acquire_valid)};
  end

  always_comb begin
    assume (nu >= NU_W'(NU_LOW) && nu <= NU_W'(NU_HIGH));
    if (nu_changed) assume (step_valid == '0 && acquire_valid == '0 && step_history == '0);
  end

  // Keep branch LLRs inside +-31
  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      assume (step_llr_a[step] != LLR_FORBIDDEN);
      assume (step_llr_b[step] != LLR_FORBIDDEN);
      assume (acquire_llr_a[step] != LLR_FORBIDDEN);
      assume (acquire_llr_b[step] != LLR_FORBIDDEN);
    end
  end

  // Start every recursion with an initial step after reset and after a size change, from the
  // start metrics of this task. A handover needs an acquisition that has written its first metrics.
  logic step_need_init;
  logic acquire_need_init;
  logic acquire_init_acs;
  logic acquired;

  always_ff @(posedge clk) begin
    if (!rst_n || nu_changed) begin
      step_need_init    <= 1'b1;
      acquire_need_init <= 1'b1;
      acquire_init_acs  <= 1'b0;
      acquired          <= 1'b0;
    end else begin
      if (|step_valid && step_init && !drop) step_need_init <= 1'b0;
      if (|acquire_valid && acquire_init && !drop) acquire_need_init <= 1'b0;
      acquire_init_acs <= |acquire_valid && acquire_init && !drop;
      if (acquire_init_acs) acquired <= 1'b1;
    end
  end

  always_comb begin
    if (|step_valid && step_need_init) assume (step_init);
    if (|step_valid && step_init) begin
      assume (step_start != MAP_START_EQUAL || EQUAL);
      assume (step_start != MAP_START_STATE0 || STATE0);
      assume (step_start != MAP_START_HANDOVER || (HANDOVER && (acquired || acquire_init_acs)));
      assume (step_start != 2'd3);
    end
    if (|acquire_valid && acquire_need_init) assume (acquire_init);
    if (|acquire_valid && acquire_init) begin
      assume (acquire_start == MAP_START_EQUAL || acquire_start == MAP_START_STATE0);
    end
  end

  // Run the acquisition (0) and the recursion under test (1), which takes the acquired metrics as
  // its handover. Both have the same direction.
  localparam int unsigned ACQUIRE = 0;
  localparam int unsigned TESTED = 1;

  logic [1:0][STEPS-1:0] pass_valid;
  logic [1:0] pass_init;
  map_start_e [1:0] pass_start;
  llr_t [1:0][STEPS-1:0] pass_llr_a;
  llr_t [1:0][STEPS-1:0] pass_llr_b;
  pm_t [1:0][M_MAX-1:0] pass_metric;
  logic [1:0][MAP_REACH_W-1:0] pass_reach;

  assign pass_valid = {step_valid, acquire_valid};
  assign pass_init  = {step_init, acquire_init};
  assign pass_start = {step_start, acquire_start};
  assign pass_llr_a = {step_llr_a, acquire_llr_a};
  assign pass_llr_b = {step_llr_b, acquire_llr_b};

  for (genvar r = 0; r < 2; r++) begin : g_recursion
    if (r == TESTED || HANDOVER) begin : g_run
      logic [STEPS-1:0] unused_acs;
      logic [STEPS-1:0][MAP_LABELS-1:0][LLR_W-1:0] unused_cost;
      pm_t [STEPS-1:0][M_MAX-1:0] unused_read;
      logic [STEPS-1:0][MAP_REACH_W-1:0] unused_read_reach;

      rsc_map_recursion #(
          .BACKWARD(BACKWARD),
          .STEPS   (STEPS)
      ) u_recursion (
          .clk            (clk),
          .rst_n          (rst_n),
          .drop           (drop),
          .config_mode    (config_mode),
          .config_nu      (config_nu),
          .config_lab_m   (config_lab_m),
          .config_lab_c   (config_lab_c),
          .step_valid     (pass_valid[r]),
          .step_init      (pass_init[r]),
          .step_start     (pass_start[r]),
          .step_llr_a     (pass_llr_a[r]),
          .step_llr_b     (pass_llr_b[r]),
          .handover_metric((r == TESTED) ? pass_metric[ACQUIRE] : '0),
          .handover_reach ((r == TESTED) ? pass_reach[ACQUIRE] : '0),
          .acs_valid      (unused_acs),
          .branch_cost    (unused_cost),
          .read_metric    (unused_read),
          .read_reach     (unused_read_reach),
          .metric         (pass_metric[r]),
          .reach          (pass_reach[r])
      );
    end else begin : g_idle
      assign pass_metric[r] = '0;
      assign pass_reach[r]  = '0;
    end
  end

endmodule
