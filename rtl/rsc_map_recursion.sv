// Max-log-MAP recursion

module rsc_map_recursion
  import rsc_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic drop,

    input siso_mode_e mode,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0][1:0] lab_m,
    input logic [M_MAX-1:0][1:0][1:0] lab_c,

    input logic step_valid,
    input logic step_init,
    input map_start_e step_start,
    input llr_t step_llr_a,
    input llr_t step_llr_b,

    input pm_t [M_MAX-1:0] handover_metric,
    input logic [MAP_REACH_W-1:0] handover_reach,

    output logic acs_valid,
    output logic [MAP_LABELS-1:0][LLR_W-1:0] branch_cost,
    output pm_t [M_MAX-1:0] read_metric,
    output logic [MAP_REACH_W-1:0] read_reach,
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
      acs_valid <= 1'b0;
    end else begin
      acs_valid <= step_valid;
    end
  end

  always_ff @(posedge clk) begin
    cost_init  <= step_init;
    cost_start <= step_start;
    for (int label = 0; label < MAP_LABELS; label++) begin
      branch_cost[label] <= label_cost(2'(label), step_llr_a, step_llr_b);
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
  pm_t mu;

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
    read_metric = cost_init ? start_metric : metric;
    read_reach = cost_init ? start_reach : reach;
    mu = cost_init ? '0 : tree_minimum;
  end

  // Add, compare, select per state
  logic [M_MAX-1:0][1:0][PM_W:0] candidate_sum;
  pm_t [M_MAX-1:0][1:0] candidate;
  pm_t [M_MAX-1:0] survivor;
  pm_t [M_MAX-1:0] next_metric;

  for (genvar q = 0; q < M_MAX; q++) begin : g_acs
    pm_t [1:0] source_metric;

    always_comb begin
      for (int j = 0; j < 2; j++) begin
        source_metric[j] = read_metric[source(q, j, NU_MAX)];
        for (int memory = 1; memory < NU_MAX; memory++) begin
          if (source_moves(q, j, memory) && nu == NU_W'(memory)) begin
            source_metric[j] = read_metric[source(q, j, memory)];
          end
        end
      end
    end

    always_comb begin
      for (int j = 0; j < 2; j++) begin
        candidate_sum[q][j] = {1'b0, source_metric[j]} + (PM_W + 1)'(branch_cost[branch_label[q][j]]);
        candidate[q][j] = candidate_sum[q][j][PM_W] ? pm_t'(PM_MAX) : candidate_sum[q][j][PM_W-1:0];
      end
      survivor[q] = (candidate[q][1] < candidate[q][0]) ? candidate[q][1] : candidate[q][0];
      next_metric[q] = survivor[q] - mu;
    end
  end

  // Register the step results
  always_ff @(posedge clk) begin
    if (acs_valid) begin
      metric <= next_metric;
      reach  <= (read_reach == REACH_ALL) ? REACH_ALL : read_reach + MAP_REACH_W'(1);
    end
  end

endmodule
