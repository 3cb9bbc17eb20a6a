// SISO engine

module rsc_siso_engine
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    rsc_siso_if.engine siso
);

  typedef struct packed {
    logic [SISO_TAG_W-1:0] tag;
    llr_t prior_a;
    llr_t prior_b;
  } step_info_t;

  // Run only on steps and flush clocks, so the stream end and a kill need no action
  logic unused_end;
  logic unused_kill;
  assign unused_end = siso.in_end;
  assign unused_kill = siso.kill;
  assign siso.busy = 1'b0;

  // Register the half configuration
  siso_mode_e mode;
  rel_rule_e rule;
  logic [SCALE_W-1:0] scale;
  logic [NU_W-1:0] nu;
  logic [M_MAX-1:0] tie_pred1;
  logic [M_MAX-1:0][1:0] lab_m;
  logic [M_MAX-1:0][1:0][1:0] lab_c;

  always_ff @(posedge clk) begin
    mode <= siso.mode;
    rule <= siso.rule;
    scale <= siso.scale;
    nu <= siso.trellis.nu;
    tie_pred1 <= siso.trellis.tie_pred1;
    lab_m <= siso.trellis.lab_m;
    lab_c <= siso.trellis.lab_c;
  end

  // Register the step input
  logic step_valid;
  logic step_first;
  logic step_known_start;
  logic step_last;
  logic step_flush;
  step_info_t step_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      step_first <= 1'b0;
      step_known_start <= 1'b0;
      step_last <= 1'b0;
      step_flush <= 1'b0;
    end else begin
      step_valid <= siso.in_valid;
      step_first <= siso.in_valid && siso.in_first;
      step_known_start <= siso.in_valid && siso.in_known_start;
      step_last <= siso.in_valid && siso.in_last;
      step_flush <= !siso.in_valid && siso.in_flush;
    end
  end

  always_ff @(posedge clk) begin
    step_info <= '{tag: siso.in_tag, prior_a: siso.in_llr_a, prior_b: siso.in_llr_b};
  end

  // Compute metrics, decisions and the best state
  logic xchg_step;
  logic xchg_flush;
  logic xchg_first;
  logic xchg_valid;
  logic [M_MAX-1:0] xchg_win;
  rel_t [M_MAX-1:0] xchg_delta;
  logic read_valid;
  state_t read_state;

  rsc_metric_manager u_metric_manager (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (mode),
      .nu              (nu),
      .tie_pred1       (tie_pred1),
      .lab_m           (lab_m),
      .lab_c           (lab_c),
      .step_valid      (step_valid),
      .step_first      (step_first),
      .step_known_start(step_known_start),
      .step_last       (step_last),
      .step_flush      (step_flush),
      .step_llr_a      (step_info.prior_a),
      .step_llr_b      (step_info.prior_b),
      .xchg_step       (xchg_step),
      .xchg_flush      (xchg_flush),
      .xchg_first      (xchg_first),
      .xchg_win        (xchg_win),
      .xchg_delta      (xchg_delta),
      .read_valid      (read_valid),
      .read_state      (read_state)
  );

  assign xchg_valid = xchg_step || xchg_flush;

  // Exchange decisions and reliabilities. The exchange takes the registered decisions and
  // differences one clock behind the ACS, which keeps its muxes out of the ACS loop.
  logic [M_MAX-1:0][TB_DEPTH-1:0] differ_r0;
  logic [M_MAX-1:0][TB_DEPTH-1:0] differ_r1;
  logic [M_MAX-1:0] exit_hm;
  logic [M_MAX-1:0] exit_hc1;
  logic [M_MAX-1:0] exit_hc0;
  rel_t [M_MAX-1:0] exit_r0;
  rel_t [M_MAX-1:0] exit_r1;

  rsc_htu u_htu (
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

  rsc_rtu u_rtu (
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

  // Carry the tag and priors to the exchange stage
  step_info_t cost_info;
  step_info_t acs_info;

  always_ff @(posedge clk) begin
    cost_info <= step_info;
    acs_info  <= cost_info;
  end

  // Delay the tags and priors beside the exchange
  logic [TB_DEPTH-1:0] held;
  step_info_t [TB_DEPTH-1:0] info_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (xchg_valid) begin
      held <= {xchg_first ? '0 : held[TB_DEPTH-2:0], xchg_step};
    end
  end

  always_ff @(posedge clk) begin
    if (xchg_valid) begin
      info_line <= {info_line[TB_DEPTH-2:0], acs_info};
    end
  end

  // Deliver the exit stage
  rsc_output_calc u_output_calc (
      .clk         (clk),
      .rst_n       (rst_n),
      .mode        (mode),
      .scale       (scale),
      .read_valid  (read_valid && held[TB_DEPTH-1]),
      .read_state  (read_state),
      .exit_hm     (exit_hm),
      .exit_hc1    (exit_hc1),
      .exit_hc0    (exit_hc0),
      .exit_r0     (exit_r0),
      .exit_r1     (exit_r1),
      .read_tag    (info_line[TB_DEPTH-1].tag),
      .read_prior_a(info_line[TB_DEPTH-1].prior_a),
      .read_prior_b(info_line[TB_DEPTH-1].prior_b),
      .out_valid   (siso.out_valid),
      .out_tag     (siso.out_tag),
      .out_hard_m  (siso.out_hard_m),
      .out_hard_c  (siso.out_hard_c),
      .out_ext_a   (siso.out_ext_a),
      .out_ext_b   (siso.out_ext_b)
  );

endmodule
