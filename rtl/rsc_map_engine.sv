// Max-log-MAP engine

module rsc_map_engine
  import rsc_pkg::*;
(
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
  localparam int unsigned PERIOD_W = MAP_COUNT_W - MAP_OFFSET_W;

  typedef logic [MAP_COUNT_W-1:0] count_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic [MAP_OFFSET_W-1:0] offset_t;

  typedef struct packed {
    logic valid;
    logic init;
    map_start_e start;
    llr_t llr_a;
    llr_t llr_b;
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

  assign drop = siso.kill || (siso.in_valid && siso.in_first);

  // Register the half configuration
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
  logic step_valid;
  map_step_t step;

  always_ff @(posedge clk) begin
    if (!rst_n || siso.kill) begin
      step_valid <= 1'b0;
    end else begin
      step_valid <= siso.in_valid;
    end
  end

  always_ff @(posedge clk) begin
    step <= '{
        tag: siso.in_tag,
        llr_a: siso.in_llr_a,
        llr_b: siso.in_llr_b,
        first: siso.in_first,
        known_start: siso.in_known_start,
        last: siso.in_last,
        stream_end: siso.in_end
    };
  end

  // Advance on every step of the stream and on every clock after its end
  logic stream_open;
  logic stream_ended;
  count_t advance_count;
  count_t stream_length;
  logic step_new;
  logic step_take;
  logic advance;
  count_t position;
  period_t period;
  offset_t offset;
  logic final_advance;

  assign step_new = step_valid && step.first;
  assign step_take = step_new || (step_valid && stream_open && !stream_ended);
  assign advance = step_new || (stream_open && (stream_ended || step_valid));
  assign position = step_new ? '0 : advance_count;
  assign period = position[MAP_COUNT_W-1:MAP_OFFSET_W];
  assign offset = position[MAP_OFFSET_W-1:0];
  assign final_advance = !step_new && stream_ended &&
      position == stream_length + count_t'(DELIVER_LAG * MAP_WINDOW - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || siso.kill) begin
      stream_open <= 1'b0;
    end else if (advance) begin
      stream_open <= !final_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_count <= '0;
      stream_length <= '0;
      stream_ended  <= 1'b0;
    end else begin
      if (advance) begin
        advance_count <= position + count_t'(1);
      end
      if (step_take) begin
        stream_length <= position + count_t'(1);
        stream_ended  <= step.stream_end;
      end
    end
  end

  // Place each pass by its lag behind the window being written. A pass reads only steps that this
  // stream has written, because every step below stream_length was written after the stream began.
  function automatic logic pass_valid(period_t lag, logic reverse);
    count_t pass_position;

    pass_position = {period - lag, reverse ? ~offset : offset};
    return advance && period >= lag && pass_position < stream_length;
  endfunction

  logic acquire_valid;
  logic forward_valid;
  logic backward_valid;
  logic deliver_valid;
  logic deliver_final;

  always_comb begin
    acquire_valid  = pass_valid(period_t'(ROLE_ACQUIRE), 1'b1);
    forward_valid  = pass_valid(period_t'(ROLE_FORWARD), 1'b0);
    backward_valid = pass_valid(period_t'(ROLE_BACKWARD), 1'b1);
    deliver_valid  = pass_valid(period_t'(DELIVER_LAG), 1'b0);
    deliver_final  = deliver_valid && final_advance;
  end

  // Access each bank in the role of its window in the rotation
  logic [MAP_BANKS-1:0][MAP_BANK_W-1:0] bank_role;
  map_step_t [MAP_BANKS-1:0] bank_step;

  for (genvar bank = 0; bank < MAP_BANKS; bank++) begin : g_bank
    assign bank_role[bank] = period[MAP_BANK_W-1:0] - MAP_BANK_W'(bank);

    rsc_map_window_bank u_window_bank (
        .clk       (clk),
        .role      (bank_role[bank]),
        .offset    (offset),
        .write     (step_take),
        .write_step(step),
        .read_step (bank_step[bank])
    );
  end

  // Read each pass from its bank
  map_step_t acquire_step;
  map_step_t forward_step;
  map_step_t backward_step;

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

  logic unused_step_fields;

  assign unused_step_fields = ^{
      acquire_step.tag,
      acquire_step.first,
      acquire_step.known_start,
      forward_step.tag,
      forward_step.last,
      forward_step.stream_end,
      backward_step.first,
      backward_step.known_start
  };

  pass_step_t acquire_pass;
  pass_step_t forward_pass;
  pass_step_t backward_pass;
  logic [SISO_TAG_W-1:0] backward_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      acquire_pass.valid  <= 1'b0;
      forward_pass.valid  <= 1'b0;
      backward_pass.valid <= 1'b0;
    end else begin
      acquire_pass.valid  <= acquire_valid;
      forward_pass.valid  <= forward_valid;
      backward_pass.valid <= backward_valid;
    end
  end

  always_ff @(posedge clk) begin
    acquire_pass.init <= acquire_step.stream_end || offset == '0;
    acquire_pass.start <= end_start(acquire_step.stream_end, acquire_step.last, MAP_START_EQUAL);
    acquire_pass.llr_a <= acquire_step.llr_a;
    acquire_pass.llr_b <= acquire_step.llr_b;
    forward_pass.init <= forward_step.first;
    forward_pass.start <= forward_step.known_start ? MAP_START_STATE0 : MAP_START_EQUAL;
    forward_pass.llr_a <= forward_step.llr_a;
    forward_pass.llr_b <= forward_step.llr_b;
    backward_pass.init <= backward_step.stream_end || offset == '0;
    backward_pass.start <= end_start(
        backward_step.stream_end, backward_step.last, MAP_START_HANDOVER
    );
    backward_pass.llr_a <= backward_step.llr_a;
    backward_pass.llr_b <= backward_step.llr_b;
    backward_tag <= backward_step.tag;
  end

  // Carry the buffer address and the delivery beside the passes
  logic [OUTPUT_STAGE:1] line_deliver;
  logic [OUTPUT_STAGE:1] line_final;
  logic [OUTPUT_STAGE:1][MAP_OFFSET_W-1:0] line_offset;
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

  // Run the three recursions
  logic unused_acquire_acs;
  logic [MAP_LABELS-1:0][LLR_W-1:0] unused_acquire_cost;
  pm_t [M_MAX-1:0] unused_acquire_read;
  logic [MAP_REACH_W-1:0] unused_acquire_read_reach;
  pm_t [M_MAX-1:0] acquire_metric;
  logic [MAP_REACH_W-1:0] acquire_reach;

  rsc_map_recursion #(
      .BACKWARD(1'b1)
  ) u_acquire (
      .clk            (clk),
      .rst_n          (rst_n),
      .drop           (drop),
      .mode           (mode),
      .nu             (nu),
      .lab_m          (lab_m),
      .lab_c          (lab_c),
      .step_valid     (acquire_pass.valid),
      .step_init      (acquire_pass.init),
      .step_start     (acquire_pass.start),
      .step_llr_a     (acquire_pass.llr_a),
      .step_llr_b     (acquire_pass.llr_b),
      .handover_metric('0),
      .handover_reach ('0),
      .acs_valid      (unused_acquire_acs),
      .branch_cost    (unused_acquire_cost),
      .read_metric    (unused_acquire_read),
      .read_reach     (unused_acquire_read_reach),
      .metric         (acquire_metric),
      .reach          (acquire_reach)
  );

  logic forward_acs;
  logic [MAP_LABELS-1:0][LLR_W-1:0] unused_forward_cost;
  map_alpha_t alpha_write;
  pm_t [M_MAX-1:0] unused_forward_metric;
  logic [MAP_REACH_W-1:0] unused_forward_reach;

  rsc_map_recursion #(
      .BACKWARD(1'b0)
  ) u_forward (
      .clk            (clk),
      .rst_n          (rst_n),
      .drop           (drop),
      .mode           (mode),
      .nu             (nu),
      .lab_m          (lab_m),
      .lab_c          (lab_c),
      .step_valid     (forward_pass.valid),
      .step_init      (forward_pass.init),
      .step_start     (forward_pass.start),
      .step_llr_a     (forward_pass.llr_a),
      .step_llr_b     (forward_pass.llr_b),
      .handover_metric('0),
      .handover_reach ('0),
      .acs_valid      (forward_acs),
      .branch_cost    (unused_forward_cost),
      .read_metric    (alpha_write.metric),
      .read_reach     (alpha_write.reach),
      .metric         (unused_forward_metric),
      .reach          (unused_forward_reach)
  );

  logic backward_acs;
  logic [MAP_LABELS-1:0][LLR_W-1:0] backward_cost;
  pm_t [M_MAX-1:0] beta;
  logic [MAP_REACH_W-1:0] beta_reach;
  pm_t [M_MAX-1:0] unused_backward_metric;
  logic [MAP_REACH_W-1:0] unused_backward_reach;

  rsc_map_recursion #(
      .BACKWARD(1'b1)
  ) u_backward (
      .clk            (clk),
      .rst_n          (rst_n),
      .drop           (drop),
      .mode           (mode),
      .nu             (nu),
      .lab_m          (lab_m),
      .lab_c          (lab_c),
      .step_valid     (backward_pass.valid),
      .step_init      (backward_pass.init),
      .step_start     (backward_pass.start),
      .step_llr_a     (backward_pass.llr_a),
      .step_llr_b     (backward_pass.llr_b),
      .handover_metric(acquire_metric),
      .handover_reach (acquire_reach),
      .acs_valid      (backward_acs),
      .branch_cost    (backward_cost),
      .read_metric    (beta),
      .read_reach     (beta_reach),
      .metric         (unused_backward_metric),
      .reach          (unused_backward_reach)
  );

  // Keep the forward metrics of a window for the backward pass one window later
  map_alpha_t alpha_read;

  rsc_map_buffer #(
      .WIDTH($bits(map_alpha_t))
  ) u_alpha_buffer (
      .clk       (clk),
      .reverse   (line_reverse[ALPHA_STAGE]),
      .offset    (line_offset[ALPHA_STAGE]),
      .write     (forward_acs),
      .write_data(alpha_write),
      .read_data (alpha_read)
  );

  // Form the LLRs and extrinsics of the backward steps
  logic [SISO_TAG_W-1:0] llr_tag;
  llr_t llr_prior_a;
  llr_t llr_prior_b;
  logic result_valid;
  map_result_t result;

  always_ff @(posedge clk) begin
    llr_tag <= backward_tag;
    llr_prior_a <= backward_pass.llr_a;
    llr_prior_b <= backward_pass.llr_b;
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
      .step_valid     (backward_acs),
      .step_tag       (llr_tag),
      .step_prior_a   (llr_prior_a),
      .step_prior_b   (llr_prior_b),
      .step_cost      (backward_cost),
      .step_alpha     (alpha_read),
      .step_beta      (beta),
      .step_beta_reach(beta_reach),
      .result_valid   (result_valid),
      .result         (result)
  );

  // Turn the backward results into step order
  map_result_t deliver_result;

  rsc_map_buffer #(
      .WIDTH($bits(map_result_t))
  ) u_output_buffer (
      .clk       (clk),
      .reverse   (line_reverse[OUTPUT_STAGE]),
      .offset    (line_offset[OUTPUT_STAGE]),
      .write     (result_valid),
      .write_data(result),
      .read_data (deliver_result)
  );

  // Deliver the oldest window
  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      siso.out_valid <= 1'b0;
    end else begin
      siso.out_valid <= line_deliver[OUTPUT_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (line_deliver[OUTPUT_STAGE]) begin
      siso.out_tag <= deliver_result.tag;
      siso.out_hard_m <= deliver_result.hard_m;
      siso.out_hard_c <= deliver_result.hard_c;
      siso.out_ext_a <= deliver_result.ext_a;
      siso.out_ext_b <= deliver_result.ext_b;
    end
  end

  // Stay busy from the first step until the last result has left
  logic out_final;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      out_final <= 1'b0;
    end else begin
      out_final <= line_final[OUTPUT_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || siso.kill) begin
      siso.busy <= 1'b0;
    end else if (siso.in_valid && siso.in_first) begin
      siso.busy <= 1'b1;
    end else if (out_final) begin
      siso.busy <= 1'b0;
    end
  end

endmodule
