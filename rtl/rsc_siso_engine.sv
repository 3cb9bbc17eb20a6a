// SISO engine

module rsc_siso_engine
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    rsc_siso_if.engine siso
);

  localparam int unsigned POSITION_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam int unsigned STAMP_W = 5;

  // Clocks from a step's input to its exit read when the result is on time at two steps a clock.
  // A step that opens a full clock is read one clock sooner, because the step 31 later then closes
  // a full clock, so the output calculator holds that read for a clock. The stamp wraps, so a read
  // 32 clocks later than that is held as well, which costs a clock but keeps the order.
  localparam int unsigned READ_CLOCKS = 20;

  typedef struct packed {
    logic [SISO_TAG_W-1:0] tag;
    llr_t prior_a;
    llr_t prior_b;
    logic [POSITION_W-1:0] position;
    logic [STAMP_W-1:0] stamp;
  } step_info_t;

  // Run only on steps and flush clocks, so the stream end and a kill need no action
  logic [STEPS-1:0] unused_end;
  logic unused_kill;
  assign unused_end  = siso.in_end;
  assign unused_kill = siso.kill;
  assign siso.busy   = 1'b0;

  // Register the half configuration
  siso_mode_e mode;
  rel_rule_e rule;
  logic [SCALE_W-1:0] scale;
  logic [NU_W-1:0] nu;
  logic [M_MAX-1:0][1:0] lab_m;
  logic [M_MAX-1:0][1:0][1:0] lab_c;

  always_ff @(posedge clk) begin
    mode <= siso.mode;
    rule <= siso.rule;
    scale <= siso.scale;
    nu <= siso.trellis.nu;
    lab_m <= siso.trellis.lab_m;
    lab_c <= siso.trellis.lab_c;
  end

  // Stamp every step with its input clock
  logic [STAMP_W-1:0] clock_stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_stamp <= '0;
    end else begin
      clock_stamp <= clock_stamp + 1'b1;
    end
  end

  // Register the tags and priors of every step
  step_info_t [STEPS-1:0] step_info;

  always_ff @(posedge clk) begin
    for (int s = 0; s < STEPS; s++) begin
      step_info[s] <= '{
          tag: siso.in_tag[s],
          prior_a: siso.in_llr_a[s],
          prior_b: siso.in_llr_b[s],
          position: POSITION_W'(s),
          stamp: clock_stamp
      };
    end
  end

  // Compute metrics, decisions and the best state of every step. The manager takes the interface
  // values and registers them itself, so that it meets its port budgets as a layout unit.
  logic [STEPS-1:0] xchg_step;
  logic [STEPS-1:0] xchg_flush;
  logic [STEPS-1:0] xchg_first;
  logic [STEPS-1:0] xchg_valid;
  logic [STEPS-1:0][M_MAX-1:0] xchg_win;
  rel_t [STEPS-1:0][M_MAX-1:0] xchg_delta;
  logic [STEPS-1:0] read_valid;
  state_t [STEPS-1:0] read_state;

  rsc_metric_manager #(
      .STEPS(STEPS)
  ) u_metric_manager (
      .clk             (clk),
      .rst_n           (rst_n),
      .siso_mode       (siso.mode),
      .siso_nu         (siso.trellis.nu),
      .siso_tie_pred1  (siso.trellis.tie_pred1),
      .siso_lab_m      (siso.trellis.lab_m),
      .siso_lab_c      (siso.trellis.lab_c),
      .siso_valid      (siso.in_valid),
      .siso_first      (siso.in_first),
      .siso_known_start(siso.in_known_start),
      .siso_last       (siso.in_last),
      .siso_flush      (siso.in_flush),
      .siso_llr_a      (siso.in_llr_a),
      .siso_llr_b      (siso.in_llr_b),
      .xchg_step       (xchg_step),
      .xchg_flush      (xchg_flush),
      .xchg_first      (xchg_first),
      .xchg_win        (xchg_win),
      .xchg_delta      (xchg_delta),
      .read_valid      (read_valid),
      .read_state      (read_state)
  );

  assign xchg_valid = xchg_step | xchg_flush;

  // Exchange decisions and reliabilities. The exchange takes the registered decisions and
  // differences one clock behind the ACS, which keeps its muxes out of the ACS loop.
  logic [STEPS-1:0][M_MAX-1:0][TB_DEPTH-1:0] differ_r0;
  logic [STEPS-1:0][M_MAX-1:0][TB_DEPTH-1:0] differ_r1;
  logic [STEPS-1:0][M_MAX-1:0] exit_hm;
  logic [STEPS-1:0][M_MAX-1:0] exit_hc1;
  logic [STEPS-1:0][M_MAX-1:0] exit_hc0;
  rel_t [STEPS-1:0][M_MAX-1:0] exit_r0;
  rel_t [STEPS-1:0][M_MAX-1:0] exit_r1;

  rsc_htu #(
      .STEPS(STEPS)
  ) u_htu (
      .clk       (clk),
      .mode      (mode),
      .nu        (nu),
      .lab_m     (lab_m),
      .lab_c     (lab_c),
      .xchg_valid(xchg_valid),
      .xchg_win  (xchg_win),
      .differ_r0 (differ_r0),
      .differ_r1 (differ_r1),
      .exit_hm   (exit_hm),
      .exit_hc1  (exit_hc1),
      .exit_hc0  (exit_hc0)
  );

  rsc_rtu #(
      .STEPS(STEPS)
  ) u_rtu (
      .clk       (clk),
      .mode      (mode),
      .rule      (rule),
      .nu        (nu),
      .xchg_valid(xchg_valid),
      .xchg_win  (xchg_win),
      .xchg_delta(xchg_delta),
      .differ_r0 (differ_r0),
      .differ_r1 (differ_r1),
      .exit_r0   (exit_r0),
      .exit_r1   (exit_r1)
  );

  // Carry the tags and priors to the exchange stage
  step_info_t [STEPS-1:0] cost_info;
  step_info_t [STEPS-1:0] acs_info;

  always_ff @(posedge clk) begin
    cost_info <= step_info;
    acs_info  <= cost_info;
  end

  // Delay the tags and priors beside the exchange, moving by the updates of the clock
  logic [TB_DEPTH-1:0] held;
  step_info_t [TB_DEPTH-1:0] info_line;

  for (genvar s = 0; s < STEPS; s++) begin : g_line
    logic [TB_DEPTH-1:0] held_in;
    logic [TB_DEPTH-1:0] held_out;
    step_info_t [TB_DEPTH-1:0] info_in;
    step_info_t [TB_DEPTH-1:0] info_out;

    if (s == 0) begin : g_registered
      assign held_in = held;
      assign info_in = info_line;
    end else begin : g_chained
      assign held_in = g_line[s-1].held_out;
      assign info_in = g_line[s-1].info_out;
    end

    always_comb begin
      held_out = held_in;
      info_out = info_in;
      if (xchg_valid[s]) begin
        held_out = {xchg_first[s] ? '0 : held_in[TB_DEPTH-2:0], xchg_step[s]};
        info_out = {info_in[TB_DEPTH-2:0], acs_info[s]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (|xchg_valid) begin
      held <= g_line[STEPS-1].held_out;
    end
  end

  always_ff @(posedge clk) begin
    if (|xchg_valid) begin
      info_line <= g_line[STEPS-1].info_out;
    end
  end

  // Register the oldest entry as each update but the last leaves it
  logic [STEPS-1:0] exit_held;
  step_info_t [STEPS-1:0] exit_info;

  for (genvar s = 0; s < STEPS; s++) begin : g_exit
    if (s == STEPS - 1) begin : g_last
      assign exit_held[s] = held[TB_DEPTH-1];
      assign exit_info[s] = info_line[TB_DEPTH-1];
    end else begin : g_earlier
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          exit_held[s] <= 1'b0;
        end else if (xchg_valid[s]) begin
          exit_held[s] <= g_line[s].held_out[TB_DEPTH-1];
        end
      end

      always_ff @(posedge clk) begin
        if (xchg_valid[s]) begin
          exit_info[s] <= g_line[s].info_out[TB_DEPTH-1];
        end
      end
    end
  end

  // Deliver the exit stage of every step
  logic [STEPS-1:0] deliver;
  logic [STEPS-1:0] read_early;
  logic [STEPS-1:0][POSITION_W-1:0] read_position;
  logic [STEPS-1:0][SISO_TAG_W-1:0] read_tag;
  llr_t [STEPS-1:0] read_prior_a;
  llr_t [STEPS-1:0] read_prior_b;

  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      logic [STAMP_W-1:0] age;
      age = clock_stamp - exit_info[s].stamp;
      deliver[s] = read_valid[s] && exit_held[s];
      read_early[s] = STEPS > 1 && age == STAMP_W'(READ_CLOCKS - 1);
      read_position[s] = exit_info[s].position;
      read_tag[s] = exit_info[s].tag;
      read_prior_a[s] = exit_info[s].prior_a;
      read_prior_b[s] = exit_info[s].prior_b;
    end
  end

  rsc_output_calc #(
      .STEPS(STEPS)
  ) u_output_calc (
      .clk          (clk),
      .rst_n        (rst_n),
      .mode         (mode),
      .scale        (scale),
      .read_valid   (deliver),
      .read_early   (read_early),
      .read_position(read_position),
      .read_state   (read_state),
      .exit_hm      (exit_hm),
      .exit_hc1     (exit_hc1),
      .exit_hc0     (exit_hc0),
      .exit_r0      (exit_r0),
      .exit_r1      (exit_r1),
      .read_tag     (read_tag),
      .read_prior_a (read_prior_a),
      .read_prior_b (read_prior_b),
      .out_valid    (siso.out_valid),
      .out_tag      (siso.out_tag),
      .out_hard_m   (siso.out_hard_m),
      .out_hard_c   (siso.out_hard_c),
      .out_ext_a    (siso.out_ext_a),
      .out_ext_b    (siso.out_ext_b)
  );

endmodule
