// SISO metric manager

module rsc_metric_manager
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input siso_mode_e mode,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0] tie_pred1,
    input logic [M_MAX-1:0][1:0] lab_m,
    input logic [M_MAX-1:0][1:0][1:0] lab_c,

    input logic step_valid,
    input logic step_first,
    input logic step_known_start,
    input logic step_last,
    input logic step_flush,
    input llr_t step_llr_a,
    input llr_t step_llr_b,

    output logic xchg_step,
    output logic xchg_flush,
    output logic xchg_first,
    output logic [M_MAX-1:0] xchg_win,
    output rel_t [M_MAX-1:0] xchg_delta,

    output logic   read_valid,
    output state_t read_state
);

  localparam int unsigned COST_W = LLR_W;
  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned LABELS = 4;
  localparam int unsigned FLUSH_W = $clog2(TB_DEPTH);
  localparam int unsigned FLUSH_STEPS = TB_DEPTH - 1;

  typedef logic [COST_W-1:0] cost_t;
  typedef logic [MAG_W-1:0] magnitude_t;

  // Mask the states outside the trellis
  logic [M_MAX-1:0] active;
  state_t state_mask;

  always_comb begin
    state_mask = state_t'((1 << nu) - 1);
    for (int q = 0; q < M_MAX; q++) begin
      active[q] = state_t'(q) <= state_mask;
    end
  end

  // Look up the label pair of every edge
  logic [M_MAX-1:0][1:0][1:0] branch_label;

  always_ff @(posedge clk) begin
    for (int q = 0; q < M_MAX; q++) begin
      for (int j = 0; j < 2; j++) begin
        branch_label[q][j] <= (mode == MODE_OUTER) ? lab_c[q][j] : {lab_m[q][j], lab_c[q][j][0]};
      end
    end
  end

  // Cost each label pair
  magnitude_t [1:0] cost_a;
  magnitude_t [1:0] cost_b;

  always_comb begin
    cost_a[0] = step_llr_a[LLR_W-1] ? magnitude_t'(-step_llr_a) : '0;
    cost_a[1] = step_llr_a[LLR_W-1] ? '0 : magnitude_t'(step_llr_a);
    cost_b[0] = step_llr_b[LLR_W-1] ? magnitude_t'(-step_llr_b) : '0;
    cost_b[1] = step_llr_b[LLR_W-1] ? '0 : magnitude_t'(step_llr_b);
  end

  logic cost_valid;
  logic cost_first;
  logic cost_known_start;
  logic cost_last;
  logic cost_flush;
  cost_t [LABELS-1:0] branch_cost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_valid <= 1'b0;
      cost_first <= 1'b0;
      cost_known_start <= 1'b0;
      cost_last <= 1'b0;
      cost_flush <= 1'b0;
    end else begin
      cost_valid <= step_valid;
      cost_first <= step_valid && step_first;
      cost_known_start <= step_valid && step_known_start;
      cost_last <= step_valid && step_last;
      cost_flush <= !step_valid && step_flush;
    end
  end

  always_ff @(posedge clk) begin
    for (int label = 0; label < LABELS; label++) begin
      branch_cost[label] <= cost_t'(cost_a[label>>1]) + cost_t'(cost_b[label&1]);
    end
  end

  // Find the minimum stored metric
  pm_t [M_MAX-1:0] metric;
  pm_t tree_minimum;
  state_t tree_index;

  rsc_min_tree u_min_tree (
      .metric (metric),
      .active (active),
      .minimum(tree_minimum),
      .index  (tree_index)
  );

  // Set the start metrics of a window. The minimum is taken from the stored metrics by its own tree,
  // so it settles beside the add and compare and only the subtraction follows the select.
  pm_t [M_MAX-1:0] start_metric;
  pm_t [M_MAX-1:0] read_metric;
  pm_t mu;

  always_comb begin
    for (int q = 0; q < M_MAX; q++) begin
      start_metric[q] = (q == 0 || !cost_known_start) ? '0 : pm_t'(PM_MAX);
    end
    read_metric = cost_first ? start_metric : metric;
    mu = cost_first ? '0 : tree_minimum;
  end

  // Add, compare, select per state
  logic [M_MAX-1:0][1:0][PM_W:0] candidate_sum;
  pm_t [M_MAX-1:0][1:0] candidate;
  pm_t [M_MAX-1:0] survivor;
  pm_t [M_MAX-1:0] next_metric;
  logic [M_MAX-1:0] next_win;
  rel_t [M_MAX-1:0] next_delta;

  for (genvar q = 0; q < M_MAX; q++) begin : g_acs
    pm_t pred1_metric;
    pm_t gap;

    always_comb begin
      pred1_metric = read_metric[pred1(q, NU_MAX)];
      for (int memory = 1; memory < NU_MAX; memory++) begin
        if (pred1_moves(q, memory) && nu == NU_W'(memory)) begin
          pred1_metric = read_metric[pred1(q, memory)];
        end
      end
    end

    always_comb begin
      candidate_sum[q][0] = {1'b0, read_metric[q>>1]} + (PM_W + 1)'(branch_cost[branch_label[q][0]]);
      candidate_sum[q][1] = {1'b0, pred1_metric} + (PM_W + 1)'(branch_cost[branch_label[q][1]]);
      for (int j = 0; j < 2; j++) begin
        candidate[q][j] = candidate_sum[q][j][PM_W] ? pm_t'(PM_MAX) : candidate_sum[q][j][PM_W-1:0];
      end

      // Lower table row wins a tie
      if (tie_pred1[q]) begin
        next_win[q] = !(candidate[q][0] < candidate[q][1]);
      end else begin
        next_win[q] = candidate[q][1] < candidate[q][0];
      end
      survivor[q] = next_win[q] ? candidate[q][1] : candidate[q][0];
      next_metric[q] = survivor[q] - mu;

      gap = (candidate[q][0] < candidate[q][1]) ? candidate[q][1] - candidate[q][0]
                                                : candidate[q][0] - candidate[q][1];
      next_delta[q] = (gap > pm_t'(REL_MAX)) ? rel_t'(REL_MAX) : gap[REL_W-1:0];
    end
  end

  // Register the step results
  logic acs_valid;
  logic acs_first;
  logic acs_last;
  logic acs_flush;
  logic [M_MAX-1:0] acs_win;
  rel_t [M_MAX-1:0] acs_delta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acs_valid <= 1'b0;
      acs_first <= 1'b0;
      acs_last  <= 1'b0;
      acs_flush <= 1'b0;
    end else begin
      acs_valid <= cost_valid;
      acs_first <= cost_first;
      acs_last  <= cost_last;
      acs_flush <= cost_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (cost_valid) begin
      metric <= next_metric;
      acs_win <= next_win;
      acs_delta <= next_delta;
    end
  end

  // Count the flush clocks after the trellis end
  logic [FLUSH_W-1:0] flush_count;
  logic flush_step;
  logic flush_win;

  assign flush_step = acs_flush && flush_count != '0;

  always_comb begin
    unique case (nu)
      NU_W'(1): flush_win = read_state[0];
      NU_W'(2): flush_win = read_state[1];
      NU_W'(3): flush_win = read_state[2];
      default:  flush_win = read_state[3];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_count <= '0;
      read_valid  <= 1'b0;
    end else begin
      if (acs_valid) begin
        flush_count <= acs_last ? FLUSH_W'(FLUSH_STEPS) : '0;
      end else if (flush_step) begin
        flush_count <= flush_count - FLUSH_W'(1);
      end
      read_valid <= acs_valid || flush_step;
    end
  end

  // Pick the best state of the step, or walk the flush path
  always_ff @(posedge clk) begin
    if (acs_valid) begin
      read_state <= (acs_last && mode == MODE_OUTER) ? '0 : tree_index;
    end else if (flush_step) begin
      read_state <= (read_state << 1) & state_mask;
    end
  end

  // A flush clock forces every survivor onto the path from the end state through (q << 1) and
  // sets the difference to 63. The next read state then exits the next older stage of the end
  // state, and its reliabilities pass unchanged, so the exchange needs no stage select.
  assign xchg_step  = acs_valid;
  assign xchg_flush = flush_step;
  assign xchg_first = acs_valid && acs_first;

  always_comb begin
    for (int q = 0; q < M_MAX; q++) begin
      xchg_win[q]   = acs_valid ? acs_win[q] : flush_win;
      xchg_delta[q] = acs_valid ? acs_delta[q] : rel_t'(REL_MAX);
    end
  end

endmodule
