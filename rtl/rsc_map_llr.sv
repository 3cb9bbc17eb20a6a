// Max-log-MAP LLR stage

module rsc_map_llr
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic drop,

    input siso_mode_e mode,
    input logic [SCALE_W-1:0] scale,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0][1:0] lab_m,
    input logic [M_MAX-1:0][1:0][1:0] lab_c,

    input logic step_valid,
    input logic [SISO_TAG_W-1:0] step_tag,
    input llr_t step_prior_a,
    input llr_t step_prior_b,
    input logic [MAP_LABELS-1:0][LLR_W-1:0] step_cost,
    input map_alpha_t step_alpha,
    input pm_t [M_MAX-1:0] step_beta,
    input logic [MAP_REACH_W-1:0] step_beta_reach,

    output logic result_valid,
    output map_result_t result
);

  localparam int unsigned BITS = 3;
  localparam int unsigned TREES = 2 * BITS;
  localparam int unsigned LEVELS = $clog2(EDGES_MAX);
  localparam int unsigned SPLIT_LEVEL = 3;
  localparam int unsigned BIT_M = 2;
  localparam int unsigned BIT_C1 = 1;
  localparam int unsigned BIT_C0 = 0;

  typedef logic [MAP_SUM_W-1:0] sum_t;

  typedef struct packed {
    logic [SISO_TAG_W-1:0] tag;
    llr_t prior_a;
    llr_t prior_b;
  } step_info_t;

  // Look up the cost label and the three label bits of every edge
  logic [M_MAX-1:0][1:0][1:0] edge_label;
  logic [M_MAX-1:0][1:0][BITS-1:0] edge_bits;

  always_ff @(posedge clk) begin
    for (int q = 0; q < M_MAX; q++) begin
      for (int j = 0; j < 2; j++) begin
        edge_label[q][j] <= (mode == MODE_OUTER) ? lab_c[q][j] : {lab_m[q][j], lab_c[q][j][0]};
        edge_bits[q][j]  <= {lab_m[q][j], lab_c[q][j]};
      end
    end
  end

  // Carry the step valid down the entry, sum, split, LLR and result stages
  localparam int unsigned STAGES = 5;

  logic [STAGES-1:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], step_valid};
    end
  end

  assign result_valid = stage_valid[STAGES-1];

  // Register the step
  step_info_t entry_info;
  logic [MAP_LABELS-1:0][LLR_W-1:0] entry_cost;
  map_alpha_t entry_alpha;
  pm_t [M_MAX-1:0] entry_beta;
  logic [MAP_REACH_W-1:0] entry_beta_reach;

  always_ff @(posedge clk) begin
    entry_info <= '{tag: step_tag, prior_a: step_prior_a, prior_b: step_prior_b};
    entry_cost <= step_cost;
    entry_alpha <= step_alpha;
    entry_beta <= step_beta;
    entry_beta_reach <= step_beta_reach;
  end

  // Flag the states that no path joins to a known start or to a terminated end
  logic [M_MAX-1:0] alpha_flag;
  logic [M_MAX-1:0] beta_flag;

  always_comb begin
    for (int p = 0; p < M_MAX; p++) begin
      alpha_flag[p] = (p >> entry_alpha.reach) != 0;
      beta_flag[p]  = 1'b0;
      for (int distance = 0; distance < NU_MAX; distance++) begin
        if (entry_beta_reach == MAP_REACH_W'(distance) && nu > NU_W'(distance)) begin
          beta_flag[p] = (p & ((1 << (nu - NU_W'(distance))) - 1)) != 0;
        end
      end
    end
  end

  // Sum the three terms of every edge
  step_info_t sum_info;
  sum_t [M_MAX-1:0][1:0] edge_sum;
  logic [M_MAX-1:0][1:0] edge_counted;

  for (genvar q = 0; q < M_MAX; q++) begin : g_edge
    for (genvar j = 0; j < 2; j++) begin : g_pred
      int unsigned pred;

      always_comb begin
        pred = (j == 0) ? q >> 1 : pred1(q, NU_MAX);
        for (int memory = 1; memory < NU_MAX; memory++) begin
          if (j == 1 && pred1_moves(q, memory) && nu == NU_W'(memory)) begin
            pred = pred1(q, memory);
          end
        end
      end

      always_ff @(posedge clk) begin
        edge_sum[q][j] <= sum_t'(entry_alpha.metric[pred]) + sum_t'(entry_cost[edge_label[q][j]]) +
            sum_t'(entry_beta[q]);
        edge_counted[q][j] <= q < (1 << nu) && !alpha_flag[pred] && !beta_flag[q];
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_info <= entry_info;
  end

  // Take the masked minimum of every label bit value, registered partway down the tree
  step_info_t split_info;
  sum_t [TREES-1:0] minimum;

  always_ff @(posedge clk) begin
    split_info <= sum_info;
  end

  for (genvar tree = 0; tree < TREES; tree++) begin : g_tree
    for (genvar level = 0; level <= LEVELS; level++) begin : g_level
      localparam int unsigned NODES = EDGES_MAX >> level;

      sum_t [NODES-1:0] value;

      if (level == 0) begin : g_leaf
        for (genvar e = 0; e < NODES; e++) begin : g_edge
          assign value[e] = (edge_counted[e/2][e%2] && edge_bits[e/2][e%2][tree/2] == 1'(tree % 2))
                          ? edge_sum[e/2][e%2] : sum_t'(MAP_SUM_MAX);
        end
      end else begin : g_node
        sum_t [NODES-1:0] smaller;

        for (genvar node = 0; node < NODES; node++) begin : g_pair
          assign smaller[node] = (g_level[level-1].value[2*node+1] < g_level[level-1].value[2*node])
                               ? g_level[level-1].value[2*node+1] : g_level[level-1].value[2*node];
        end

        if (level == SPLIT_LEVEL) begin : g_register
          always_ff @(posedge clk) begin
            value <= smaller;
          end
        end else begin : g_pass
          assign value = smaller;
        end
      end
    end

    assign minimum[tree] = g_level[LEVELS].value[0];
  end

  // Subtract the minima of each bit
  step_info_t llr_info;
  soft_llr_t [BITS-1:0] llr;

  always_ff @(posedge clk) begin
    llr_info <= split_info;
    for (int x = 0; x < BITS; x++) begin
      llr[x] <= soft_llr_t'({1'b0, minimum[2*x+1]}) - soft_llr_t'({1'b0, minimum[2*x]});
    end
  end

  // Decide the bits and form the extrinsics
  always_ff @(posedge clk) begin
    result.tag <= llr_info.tag;
    result.hard_m <= llr[BIT_M] < 0;
    result.hard_c <= {llr[BIT_C1] < 0, llr[BIT_C0] < 0};
    if (mode == MODE_OUTER) begin
      result.ext_a <= scaled_extrinsic(llr[BIT_C1], llr_info.prior_a, scale);
      result.ext_b <= scaled_extrinsic(llr[BIT_C0], llr_info.prior_b, scale);
    end else begin
      result.ext_a <= scaled_extrinsic(llr[BIT_M], llr_info.prior_a, scale);
      result.ext_b <= '0;
    end
  end

endmodule
