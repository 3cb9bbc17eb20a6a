// Max-log-MAP recursion

module rsc_map_recursion
  import rsc_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic drop,

    input siso_mode_e mode,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0][1:0] lab_m,
    input logic [M_MAX-1:0][1:0][1:0] lab_c,

    // Steps in the order of the recursion, the start metrics set before the first valid one
    input logic [STEPS-1:0] step_valid,
    input logic step_init,
    input map_start_e step_start,
    input llr_t [STEPS-1:0] step_llr_a,
    input llr_t [STEPS-1:0] step_llr_b,

    input pm_t [M_MAX-1:0] handover_metric,
    input logic [MAP_REACH_W-1:0] handover_reach,

    output logic [STEPS-1:0] acs_valid,
    output logic [STEPS-1:0][MAP_LABELS-1:0][LLR_W-1:0] branch_cost,
    output pm_t [STEPS-1:0][M_MAX-1:0] read_metric,
    output logic [STEPS-1:0][MAP_REACH_W-1:0] read_reach,
    output pm_t [M_MAX-1:0] metric,
    output logic [MAP_REACH_W-1:0] reach
);

  localparam logic [MAP_REACH_W-1:0] REACH_ALL = MAP_REACH_W'(NU_MAX);

  // State that candidate j of state q reads, a predecessor forward and a successor backward
  function automatic int unsigned source(int unsigned q, int unsigned j, int unsigned memory);
    if (BACKWARD) begin
      return succ(q, j, memory);
    end
    return (j == 0) ? q >> 1 : pred1(q, memory);
  endfunction

  function automatic logic source_moves(int unsigned q, int unsigned j, int unsigned memory);
    return q < (1 << memory) && source(q, j, memory) != source(q, j, NU_MAX);
  endfunction

  function automatic logic [MAP_REACH_W-1:0] reach_after(logic [MAP_REACH_W-1:0] earlier);
    return (earlier == REACH_ALL) ? REACH_ALL : earlier + MAP_REACH_W'(1);
  endfunction

  // Mask the states outside the trellis
  logic [M_MAX-1:0] active;

  always_comb begin
    for (int q = 0; q < M_MAX; q++) begin
      active[q] = q < (1 << nu);
    end
  end

  // Look up the label pair of the edge behind every candidate
  logic [M_MAX-1:0][1:0][1:0] branch_label;

  always_ff @(posedge clk) begin
    for (int q = 0; q < M_MAX; q++) begin
      for (int j = 0; j < 2; j++) begin
        int unsigned edge_state;
        int unsigned edge_pred;

        edge_state = q;
        edge_pred  = j;
        if (BACKWARD) begin
          for (int memory = 1; memory <= NU_MAX; memory++) begin
            if (nu == NU_W'(memory)) begin
              edge_state = succ(q, j, memory);
              edge_pred  = (q >> (memory - 1)) & 1;
            end
          end
        end
        branch_label[q][j] <= (mode == MODE_OUTER) ? lab_c[edge_state][edge_pred]
                                                   : {lab_m[edge_state][edge_pred], lab_c[edge_state][edge_pred][0]};
      end
    end
  end

  // Cost each label pair
  logic cost_init;
  map_start_e cost_start;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      acs_valid <= '0;
    end else begin
      acs_valid <= step_valid;
    end
  end

  always_ff @(posedge clk) begin
    cost_init  <= step_init;
    cost_start <= step_start;
    for (int step = 0; step < STEPS; step++) begin
      for (int label = 0; label < MAP_LABELS; label++) begin
        branch_cost[step][label] <= label_cost(2'(label), step_llr_a[step], step_llr_b[step]);
      end
    end
  end

  // Find the minimum stored metric
  pm_t tree_minimum;
  state_t unused_index;

  rsc_min_tree u_min_tree (
      .metric (metric),
      .active (active),
      .minimum(tree_minimum),
      .index  (unused_index)
  );

  // Set the start metrics. Every start set has a minimum of 0, so the subtraction of a start step is 0.
  pm_t [M_MAX-1:0] start_metric;
  logic [MAP_REACH_W-1:0] start_reach;

  always_comb begin
    for (int q = 0; q < M_MAX; q++) begin
      unique case (cost_start)
        MAP_START_HANDOVER: start_metric[q] = handover_metric[q];
        MAP_START_STATE0:   start_metric[q] = (q == 0) ? '0 : pm_t'(PM_MAX);
        default:            start_metric[q] = '0;
      endcase
    end
    unique case (cost_start)
      MAP_START_HANDOVER: start_reach = handover_reach;
      MAP_START_STATE0:   start_reach = '0;
      default:            start_reach = REACH_ALL;
    endcase
  end

  // Add, compare, select per step and state, each step from the metrics the one before left.
  // The normalization checker reads the sums, survivors and minima of every step.
  // verilator lint_off UNUSEDSIGNAL
  logic [STEPS-1:0][M_MAX-1:0][1:0][PM_W:0] candidate_sum;
  pm_t [STEPS-1:0][M_MAX-1:0] survivor;
  pm_t [STEPS-1:0][M_MAX-1:0] next_metric;
  pm_t [STEPS-1:0] mu;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    pm_t [M_MAX-1:0] metric_in;
    logic [MAP_REACH_W-1:0] reach_in;
    pm_t mu_in;
    logic [M_MAX-1:0][1:0][PM_W:0] sum;
    pm_t [M_MAX-1:0] best;
    pm_t [M_MAX-1:0] metric_out;
    pm_t [M_MAX-1:0] metric_next;
    logic [MAP_REACH_W-1:0] reach_next;

    if (step == 0) begin : g_start
      assign metric_in = cost_init ? start_metric : metric;
      assign reach_in  = cost_init ? start_reach : reach;
      assign mu_in     = cost_init ? '0 : tree_minimum;
    end else begin : g_chain
      assign metric_in = g_step[step-1].metric_next;
      assign reach_in  = g_step[step-1].reach_next;
      assign mu_in     = g_step[step-1].g_minimum.mu_next;
    end

    for (genvar q = 0; q < M_MAX; q++) begin : g_acs
      pm_t [1:0] source_metric;
      pm_t [1:0] candidate;

      always_comb begin
        for (int j = 0; j < 2; j++) begin
          source_metric[j] = metric_in[source(q, j, NU_MAX)];
          for (int memory = 1; memory < NU_MAX; memory++) begin
            if (source_moves(q, j, memory) && nu == NU_W'(memory)) begin
              source_metric[j] = metric_in[source(q, j, memory)];
            end
          end
        end
      end

      always_comb begin
        for (int j = 0; j < 2; j++) begin
          sum[q][j] = {1'b0, source_metric[j]} + (PM_W + 1)'(branch_cost[step][branch_label[q][j]]);
          candidate[j] = sum[q][j][PM_W] ? pm_t'(PM_MAX) : sum[q][j][PM_W-1:0];
        end
        best[q] = (candidate[1] < candidate[0]) ? candidate[1] : candidate[0];
        metric_out[q] = best[q] - mu_in;
      end
    end

    // Pass the metrics on to the next step, unchanged where this step is not valid
    assign metric_next = acs_valid[step] ? metric_out : metric_in;
    assign reach_next  = acs_valid[step] ? reach_after(reach_in) : reach_in;

    if (step + 1 < STEPS) begin : g_minimum
      pm_t step_minimum;
      pm_t mu_next;
      state_t unused_step_index;

      rsc_min_tree u_min_tree (
          .metric (metric_out),
          .active (active),
          .minimum(step_minimum),
          .index  (unused_step_index)
      );

      assign mu_next = acs_valid[step] ? step_minimum : mu_in;
    end

    assign candidate_sum[step] = sum;
    assign survivor[step] = best;
    assign next_metric[step] = metric_out;
    assign mu[step] = mu_in;
    assign read_metric[step] = metric_in;
    assign read_reach[step] = reach_in;
  end

  // Register the results of the clock's steps
  always_ff @(posedge clk) begin
    if (|acs_valid) begin
      metric <= g_step[STEPS-1].metric_next;
      reach  <= g_step[STEPS-1].reach_next;
    end
  end

endmodule
