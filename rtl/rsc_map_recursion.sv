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

    // Half configuration of the interface
    input siso_mode_e config_mode,
    input logic [NU_W-1:0] config_nu,
    input logic [M_MAX-1:0][1:0] config_lab_m,
    input logic [M_MAX-1:0][1:0][1:0] config_lab_c,

    // Steps in the order of the recursion, the start metrics set before the first valid one
    input logic [STEPS-1:0] step_valid,
    input logic step_init,
    input map_start_e step_start,
    input llr_t [STEPS-1:0] step_llr_a,
    input llr_t [STEPS-1:0] step_llr_b,

    output logic [STEPS-1:0] acs_valid,
    output logic [STEPS-1:0][MAP_LABELS-1:0][LLR_W-1:0] branch_cost,
    output pm_t [STEPS-1:0][M_MAX-1:0] read_metric,
    output logic [STEPS-1:0][MAP_REACH_W-1:0] read_reach,
    output pm_t [M_MAX-1:0] metric,
    output logic [MAP_REACH_W-1:0] reach
);

  localparam logic [MAP_REACH_W-1:0] REACH_ALL = MAP_REACH_W'(NU_MAX);

  if (STEPS > 2) begin : g_steps_check
    $error("rsc_map_recursion takes one or two steps a clock");
  end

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

  // Register the half configuration here as well as in the engine, so that the trellis size
  // selects start at a register and not at a port
  siso_mode_e mode;
  logic [NU_W-1:0] nu;
  logic [M_MAX-1:0][1:0] lab_m;
  logic [M_MAX-1:0][1:0][1:0] lab_c;

  always_ff @(posedge clk) begin
    mode  <= config_mode;
    nu    <= config_nu;
    lab_m <= config_lab_m;
    lab_c <= config_lab_c;
  end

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

  // Cost each label pair for every step, for the first valid step alone, and for both steps of
  // every two-step path
  logic cost_init;
  map_start_e cost_start;
  logic [MAP_LABELS-1:0][LLR_W-1:0] first_cost;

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
    for (int label = 0; label < MAP_LABELS; label++) begin
      first_cost[label] <= step_valid[0] ? label_cost(
          2'(label), step_llr_a[0], step_llr_b[0]
      ) : label_cost(
          2'(label), step_llr_a[STEPS-1], step_llr_b[STEPS-1]
      );
      for (int step = 0; step < STEPS; step++) begin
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

  // Set the start metrics, or keep the stored ones for a start from the acquired metrics. A start
  // step subtracts no minimum. The equal and state 0 sets have a minimum of 0, and the acquired
  // metrics keep their own, which offsets every metric of that step alike.
  pm_t [M_MAX-1:0] start_metric;
  logic [MAP_REACH_W-1:0] start_reach;

  always_comb begin
    for (int q = 0; q < M_MAX; q++) begin
      unique case (cost_start)
        MAP_START_HANDOVER: start_metric[q] = metric[q];
        MAP_START_STATE0:   start_metric[q] = (q == 0) ? '0 : pm_t'(PM_MAX);
        default:            start_metric[q] = '0;
      endcase
    end
    unique case (cost_start)
      MAP_START_HANDOVER: start_reach = reach;
      MAP_START_STATE0:   start_reach = '0;
      default:            start_reach = REACH_ALL;
    endcase
  end

  // Add, compare, select the first valid step of the clock
  pm_t [STEPS-1:0][M_MAX-1:0] survivor;
  pm_t [STEPS-1:0][M_MAX-1:0] next_metric;
  pm_t [STEPS-1:0] mu;
  pm_t [M_MAX-1:0] first_metric;
  logic [MAP_REACH_W-1:0] first_reach;

  assign first_metric = cost_init ? start_metric : metric;
  assign first_reach = cost_init ? start_reach : reach;
  assign mu[0] = cost_init ? '0 : tree_minimum;

  for (genvar q = 0; q < M_MAX; q++) begin : g_acs
    pm_t [1:0] source_metric;
    logic [1:0][LLR_W-1:0] cost;
    pm_t [1:0] unused_candidate;
    logic unused_win;
    rel_t unused_delta;

    always_comb begin
      for (int j = 0; j < 2; j++) begin
        source_metric[j] = first_metric[source(q, j, NU_MAX)];
        for (int memory = 1; memory < NU_MAX; memory++) begin
          if (source_moves(q, j, memory) && nu == NU_W'(memory)) begin
            source_metric[j] = first_metric[source(q, j, memory)];
          end
        end
        cost[j] = first_cost[branch_label[q][j]];
      end
    end

    rsc_acs u_acs (
        .metric   (source_metric),
        .cost     (cost),
        .tie_pred1(1'b0),
        .candidate(unused_candidate),
        .win      (unused_win),
        .survivor (survivor[0][q]),
        .delta    (unused_delta)
    );

    assign next_metric[0][q] = survivor[0][q] - mu[0];
  end

  assign read_metric[0] = first_metric;
  assign read_reach[0]  = first_reach;

  // Take two steps at once from the stored metrics, in the base of two single steps. The metrics
  // after the first step serve the LLR stage and the minimum that the second step subtracts.
  pm_t [M_MAX-1:0] step_metric;
  logic [MAP_REACH_W-1:0] step_reach;

  if (STEPS == 1) begin : g_one
    assign step_metric = next_metric[0];
    assign step_reach  = reach_after(first_reach);
  end else begin : g_two
    pm_t first_minimum;
    state_t unused_first_index;
    logic [MAP_LABELS-1:0][MAP_LABELS-1:0][LLR_W:0] path_cost;

    // Take the minimum after the first step from its survivors, beside the subtraction of the
    // minimum before it, to keep one subtraction off the path into the second step
    rsc_min_tree u_first_min_tree (
        .metric (survivor[0]),
        .active (active),
        .minimum(first_minimum),
        .index  (unused_first_index)
    );

    assign mu[1] = first_minimum - mu[0];

    // Sum the costs of both steps of every path, the second step's label first
    always_ff @(posedge clk) begin
      for (int second = 0; second < MAP_LABELS; second++) begin
        for (int first = 0; first < MAP_LABELS; first++) begin
          path_cost[second][first] <=
              (LLR_W + 1)'(label_cost(2'(first), step_llr_a[0], step_llr_b[0])) +
              (LLR_W + 1)'(label_cost(2'(second), step_llr_a[1], step_llr_b[1]));
        end
      end
    end

    for (genvar q = 0; q < M_MAX; q++) begin : g_radix4
      pm_t [1:0][1:0] path_metric;
      logic [1:0][1:0][LLR_W-1:0] cost_first;
      logic [1:0][1:0][LLR_W:0] cost_sum;
      logic [1:0][LLR_W-1:0] cost_second;
      logic unused_win;
      rel_t unused_delta;

      // Trace path i, j: candidate i of the second step reads state middle, and candidate j of
      // the first step reads the stored metric behind middle
      always_comb begin
        for (int i = 0; i < 2; i++) begin
          int unsigned middle;

          middle = source(q, i, NU_MAX);
          for (int memory = 1; memory < NU_MAX; memory++) begin
            if (nu == NU_W'(memory)) begin
              middle = source(q, i, memory);
            end
          end
          cost_second[i] = branch_cost[1][branch_label[q][i]];
          for (int j = 0; j < 2; j++) begin
            path_metric[i][j] = first_metric[source(middle, j, NU_MAX)];
            for (int memory = 1; memory < NU_MAX; memory++) begin
              if (nu == NU_W'(memory)) begin
                path_metric[i][j] = first_metric[source(middle, j, memory)];
              end
            end
            cost_first[i][j] = branch_cost[0][branch_label[middle][j]];
            cost_sum[i][j]   = path_cost[branch_label[q][i]][branch_label[middle][j]];
          end
        end
      end

      rsc_acs_radix4 u_acs_radix4 (
          .metric      (path_metric),
          .offset      ('0),
          .mu_first    (mu[0]),
          .cost_first  (cost_first),
          .cost_sum    (cost_sum),
          .cost_second (cost_second),
          .tie_second  (1'b0),
          .win_second  (unused_win),
          .survivor    (survivor[1][q]),
          .delta_second(unused_delta)
      );

      assign next_metric[1][q] = survivor[1][q] - mu[1];
    end

    // Take both steps, or the one valid step, whose costs the first step used
    logic [MAP_REACH_W-1:0] middle_reach;

    assign middle_reach = reach_after(first_reach);
    assign step_metric = (acs_valid == '1) ? next_metric[1] : next_metric[0];
    assign step_reach = (acs_valid == '1) ? reach_after(middle_reach) : middle_reach;
    assign read_metric[1] = acs_valid[0] ? next_metric[0] : first_metric;
    assign read_reach[1] = acs_valid[0] ? middle_reach : first_reach;
  end

  // Register the results of the clock's steps
  always_ff @(posedge clk) begin
    if (|acs_valid) begin
      metric <= step_metric;
      reach  <= step_reach;
    end
  end

endmodule
