// SISO metric manager

module rsc_metric_manager
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,

    input siso_mode_e siso_mode,
    input logic [NU_W-1:0] siso_nu,
    input logic [M_MAX-1:0] siso_tie_pred1,
    input logic [M_MAX-1:0][1:0] siso_lab_m,
    input logic [M_MAX-1:0][1:0][1:0] siso_lab_c,

    input logic [STEPS-1:0] siso_valid,
    input logic [STEPS-1:0] siso_first,
    input logic [STEPS-1:0] siso_known_start,
    input logic [STEPS-1:0] siso_last,
    input logic siso_flush,
    input llr_t [STEPS-1:0] siso_llr_a,
    input llr_t [STEPS-1:0] siso_llr_b,

    output logic [STEPS-1:0] xchg_step,
    output logic [STEPS-1:0] xchg_flush,
    output logic [STEPS-1:0] xchg_first,
    output logic [STEPS-1:0][M_MAX-1:0] xchg_win,
    output rel_t [STEPS-1:0][M_MAX-1:0] xchg_delta,

    output logic   [STEPS-1:0] read_valid,
    output state_t [STEPS-1:0] read_state
);

  localparam int unsigned COST_W = LLR_W;
  localparam int unsigned LABELS = 4;
  localparam int unsigned FLUSH_W = $clog2(TB_DEPTH);
  localparam int unsigned FLUSH_STEPS = TB_DEPTH - 1;

  typedef logic [COST_W-1:0] cost_t;

  // Register the configuration and the step input at the boundary. Every input port then meets a
  // flop within its own budget, and synthesis merges these flops with the engine's copies.
  siso_mode_e mode;
  logic [NU_W-1:0] nu;
  logic [M_MAX-1:0] tie_pred1;
  logic [M_MAX-1:0][1:0] lab_m;
  logic [M_MAX-1:0][1:0][1:0] lab_c;
  llr_t [STEPS-1:0] step_llr_a;
  llr_t [STEPS-1:0] step_llr_b;

  always_ff @(posedge clk) begin
    mode <= siso_mode;
    nu <= siso_nu;
    tie_pred1 <= siso_tie_pred1;
    lab_m <= siso_lab_m;
    lab_c <= siso_lab_c;
    step_llr_a <= siso_llr_a;
    step_llr_b <= siso_llr_b;
  end

  // Register the step flags
  logic [STEPS-1:0] step_valid;
  logic [STEPS-1:0] step_first;
  logic [STEPS-1:0] step_known_start;
  logic [STEPS-1:0] step_last;
  logic step_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= '0;
      step_first <= '0;
      step_known_start <= '0;
      step_last <= '0;
      step_flush <= 1'b0;
    end else begin
      step_valid <= siso_valid;
      step_first <= siso_valid & siso_first;
      step_known_start <= siso_valid & siso_known_start;
      step_last <= siso_valid & siso_last;
      step_flush <= !(|siso_valid) && siso_flush;
    end
  end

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

  // Register the step flags and cost each label pair
  logic [STEPS-1:0] cost_step;
  logic [STEPS-1:0] cost_start;
  logic cost_known;
  logic [STEPS-1:0] cost_end;
  logic cost_flush;
  logic cost_valid;
  cost_t [STEPS-1:0][LABELS-1:0] label_now;
  cost_t [LABELS-1:0] branch_cost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_step  <= '0;
      cost_start <= '0;
      cost_known <= 1'b0;
      cost_end   <= '0;
      cost_flush <= 1'b0;
    end else begin
      cost_step  <= step_valid;
      cost_start <= step_valid & step_first;
      cost_known <= step_valid[0] && step_known_start[0];
      cost_end   <= step_valid & step_last;
      cost_flush <= !(|step_valid) && step_flush;
    end
  end

  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      for (int label = 0; label < LABELS; label++) begin
        label_now[s][label] = label_cost(2'(label), step_llr_a[s], step_llr_b[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    branch_cost <= label_now[0];
  end

  assign cost_valid = |cost_step;

  // Signals of the step that the loop takes last. The bound checkers read some that nothing
  // else does, and synthesis drops them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic cost_first;
  logic [M_MAX-1:0][1:0][PM_W:0] candidate_sum;
  logic [M_MAX-1:0] next_win;
  pm_t [M_MAX-1:0] survivor;
  pm_t [M_MAX-1:0] next_metric;
  pm_t [M_MAX-1:0] metric;
  pm_t mu;
  /* verilator lint_on UNUSEDSIGNAL */

  // Results of the steps, registered one clock behind the costs
  logic [STEPS-1:0] acs_step;
  logic [STEPS-1:0] acs_start;
  logic [STEPS-1:0] acs_end;
  logic acs_flush;
  logic acs_valid;
  logic [STEPS-1:0][M_MAX-1:0] acs_win;
  rel_t [STEPS-1:0][M_MAX-1:0] acs_delta;
  state_t [STEPS-1:0] best_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acs_step  <= '0;
      acs_start <= '0;
      acs_end   <= '0;
      acs_flush <= 1'b0;
    end else begin
      acs_step  <= cost_step;
      acs_start <= cost_start;
      acs_end   <= cost_end;
      acs_flush <= cost_flush;
    end
  end

  assign acs_valid = |acs_step;

  if (STEPS == 1) begin : g_radix2
    // Find the minimum stored metric
    pm_t tree_minimum;
    state_t tree_index;

    rsc_min_tree u_min_tree (
        .metric (metric),
        .active (active),
        .minimum(tree_minimum),
        .index  (tree_index)
    );

    // Set the start metrics of a window. The minimum is taken from the stored metrics by its own
    // tree, so it settles beside the add and compare and only the subtraction follows the select.
    pm_t [M_MAX-1:0] start_metric;
    pm_t [M_MAX-1:0] read_metric;

    always_comb begin
      for (int q = 0; q < M_MAX; q++) begin
        start_metric[q] = (q == 0 || !cost_known) ? '0 : pm_t'(PM_MAX);
      end
      read_metric = cost_first ? start_metric : metric;
      mu = cost_first ? '0 : tree_minimum;
    end

    assign cost_first = cost_start[0];

    // Add, compare, select per state
    rel_t [M_MAX-1:0] next_delta;

    for (genvar q = 0; q < M_MAX; q++) begin : g_acs
      pm_t [1:0] source_metric;
      logic [1:0][COST_W-1:0] edge_cost;
      pm_t [1:0] unused_candidate;

      always_comb begin
        source_metric[0] = read_metric[q>>1];
        source_metric[1] = read_metric[pred1(q, NU_MAX)];
        for (int memory = 1; memory < NU_MAX; memory++) begin
          if (pred1_moves(q, memory) && nu == NU_W'(memory)) begin
            source_metric[1] = read_metric[pred1(q, memory)];
          end
        end
        for (int j = 0; j < 2; j++) begin
          edge_cost[j] = branch_cost[branch_label[q][j]];
        end
      end

      rsc_acs u_acs (
          .metric   (source_metric),
          .cost     (edge_cost),
          .tie_pred1(tie_pred1[q]),
          .candidate(unused_candidate),
          .win      (next_win[q]),
          .survivor (survivor[q]),
          .delta    (next_delta[q])
      );

      always_comb begin
        for (int j = 0; j < 2; j++) begin
          candidate_sum[q][j] = {1'b0, source_metric[j]} + (PM_W + 1)'(edge_cost[j]);
        end
      end

      assign next_metric[q] = survivor[q] - mu;
    end

    // Register the step results
    always_ff @(posedge clk) begin
      if (cost_valid) begin
        metric <= next_metric;
        acs_win[0] <= next_win;
        acs_delta[0] <= next_delta;
      end
    end

    assign best_state[0] = tree_index;
  end else begin : g_radix4
    localparam int unsigned WIDE_W = PM_W + 2;

    typedef logic [COST_W:0] path_cost_t;
    typedef logic [WIDE_W-1:0] wide_t;

    // Predecessor j of state q in a trellis of the given memory
    function automatic int unsigned back(int unsigned q, int unsigned j, int unsigned memory);
      return ((q >> 1) | (j << (memory - 1))) & (M_MAX - 1);
    endfunction

    function automatic wide_t wide_minimum(wide_t [M_MAX-1:0] value);
      wide_t [M_MAX-1:0] level;
      level = value;
      for (int width = M_MAX / 2; width >= 1; width = width / 2) begin
        for (int node = 0; node < width; node++) begin
          level[node] = (level[2*node+1] < level[2*node]) ? level[2*node+1] : level[2*node];
        end
      end
      return level[0];
    endfunction

    function automatic cost_t cost_minimum(cost_t a, cost_t b);
      return (b < a) ? b : a;
    endfunction

    // Find the label of every edge by its start state
    logic [M_MAX-1:0][1:0][1:0] leave_label;

    always_comb begin
      for (int p = 0; p < M_MAX; p++) begin
        for (int b = 0; b < 2; b++) begin
          leave_label[p][b] = branch_label[succ(p, b, NU_MAX)][(p>>(NU_MAX-1))&1];
          for (int memory = 1; memory < NU_MAX; memory++) begin
            if (nu == NU_W'(memory)) begin
              leave_label[p][b] = branch_label[succ(p, b, memory)][(p>>(memory-1))&1];
            end
          end
        end
      end
    end

    // Plan the loop's clock. A clock with one step, or whose second step starts a window, takes
    // one step in the loop, and a first step then feeds only the exchange and the read.
    logic in_pair;
    logic in_single;
    logic in_first;
    logic in_known;
    cost_t [LABELS-1:0] in_first_cost;
    cost_t [LABELS-1:0] in_second_cost;

    always_comb begin
      in_pair   = &step_valid;
      in_single = !in_pair || step_first[1];
      if (in_pair) begin
        in_first = step_first[0] || step_first[1];
        in_known = step_first[1] ? step_known_start[1] : step_known_start[0];
      end else begin
        in_first = step_first[step_valid[1]];
        in_known = step_known_start[step_valid[1]];
      end
      in_second_cost = label_now[step_valid[1]];
      in_first_cost  = in_single ? '0 : label_now[0];
    end

    // Find the smallest edge cost out of every state, and the smallest path cost of the loop's
    // steps, for the minima of the next clock
    cost_t [M_MAX-1:0] in_first_edge;
    cost_t [M_MAX-1:0] in_second_edge;
    path_cost_t [M_MAX-1:0] in_loop_path;
    wide_t [M_MAX-1:0] in_second_leaf;

    always_comb begin
      for (int p = 0; p < M_MAX; p++) begin
        in_first_edge[p] =
            cost_minimum(label_now[0][leave_label[p][0]], label_now[0][leave_label[p][1]]);
        in_second_edge[p] =
            cost_minimum(in_second_cost[leave_label[p][0]], in_second_cost[leave_label[p][1]]);
        in_second_leaf[p] = active[p] ? wide_t'(in_second_edge[p]) : '1;
      end
      for (int p = 0; p < M_MAX; p++) begin
        path_cost_t [1:0] via;
        for (int b = 0; b < 2; b++) begin
          cost_t next_edge;
          next_edge = in_second_edge[succ(p, b, NU_MAX)];
          for (int memory = 1; memory < NU_MAX; memory++) begin
            if (nu == NU_W'(memory)) next_edge = in_second_edge[succ(p, b, memory)];
          end
          via[b] = path_cost_t'(label_now[0][leave_label[p][b]]) + path_cost_t'(next_edge);
        end
        if (in_single) begin
          in_loop_path[p] = path_cost_t'(in_second_edge[p]);
        end else begin
          in_loop_path[p] = (via[1] < via[0]) ? via[1] : via[0];
        end
      end
    end

    // Register the plan and the costs, with the two costs of every label pair summed here
    logic loop_single;
    logic loop_first;
    logic loop_known;
    cost_t [LABELS-1:0] loop_first_cost;
    cost_t [LABELS-1:0] loop_second_cost;
    path_cost_t [LABELS-1:0][LABELS-1:0] loop_pair_cost;
    cost_t [M_MAX-1:0] first_edge;
    path_cost_t [M_MAX-1:0] loop_path;
    cost_t second_edge;

    always_ff @(posedge clk) begin
      loop_single <= in_single;
      loop_first <= in_first;
      loop_known <= in_known;
      loop_first_cost <= in_first_cost;
      loop_second_cost <= in_second_cost;
      for (int first = 0; first < LABELS; first++) begin
        for (int second = 0; second < LABELS; second++) begin
          loop_pair_cost[first][second] <= path_cost_t'(in_first_cost[first]) + path_cost_t'(in_second_cost[second]);
        end
      end
      first_edge  <= in_first_edge;
      loop_path   <= in_loop_path;
      second_edge <= cost_t'(wide_minimum(in_second_leaf));
    end

    assign cost_first = loop_first;

    // The loop register holds the metrics after the clock's last step before that step's own
    // minimum is subtracted. The subtraction is deferred to the next clock, where it joins the
    // clip limits, so no minimum tree is on the loop. The minimum of the register is kept beside.
    pm_t [M_MAX-1:0] stored;
    pm_t pending;
    pm_t minimum;
    pm_t [M_MAX-1:0] first_survivor;

    always_comb begin
      for (int q = 0; q < M_MAX; q++) begin
        metric[q] = stored[q] - pending;
      end
    end

    // Set the start metrics of both the loop and the first step
    pm_t [M_MAX-1:0] loop_metric;
    pm_t [M_MAX-1:0] first_metric;
    pm_t loop_offset;
    pm_t loop_mu;

    always_comb begin
      for (int q = 0; q < M_MAX; q++) begin
        loop_metric[q]  = (loop_first && (q == 0 || !loop_known)) ? '0 : loop_first ? pm_t'(PM_MAX) : stored[q];
        first_metric[q] = (cost_start[0] && (q == 0 || !cost_known)) ? '0
                        : cost_start[0] ? pm_t'(PM_MAX) : metric[q];
      end
      loop_offset = loop_first ? '0 : pending;
      loop_mu = (loop_single || loop_first) ? '0 : minimum - pending;
    end

    // Take the first step beside the loop, for the exchange and the read
    logic [M_MAX-1:0] first_win;
    rel_t [M_MAX-1:0] first_delta;
    pm_t  [M_MAX-1:0] first_next;

    for (genvar m = 0; m < M_MAX; m++) begin : g_first
      pm_t [1:0] source_metric;
      logic [1:0][COST_W-1:0] edge_cost;
      pm_t [1:0] unused_candidate;

      always_comb begin
        source_metric[0] = first_metric[m>>1];
        source_metric[1] = first_metric[pred1(m, NU_MAX)];
        for (int memory = 1; memory < NU_MAX; memory++) begin
          if (pred1_moves(m, memory) && nu == NU_W'(memory)) begin
            source_metric[1] = first_metric[pred1(m, memory)];
          end
        end
        for (int j = 0; j < 2; j++) begin
          edge_cost[j] = branch_cost[branch_label[m][j]];
        end
      end

      rsc_acs u_acs (
          .metric   (source_metric),
          .cost     (edge_cost),
          .tie_pred1(tie_pred1[m]),
          .candidate(unused_candidate),
          .win      (first_win[m]),
          .survivor (first_next[m]),
          .delta    (first_delta[m])
      );
    end

    // Take the loop's steps per state, two from the metrics two steps back or one through a
    // first step without cost
    rel_t [M_MAX-1:0] loop_delta;
    pm_t  [M_MAX-1:0] intermediate;

    for (genvar q = 0; q < M_MAX; q++) begin : g_loop
      pm_t [1:0][1:0] source_metric;
      logic [1:0][1:0][1:0] first_label;
      logic [1:0][1:0][COST_W-1:0] first_cost;
      logic [1:0][1:0][COST_W:0] pair_cost;
      logic [1:0][COST_W-1:0] second_cost;

      always_comb begin
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            source_metric[i][j] = loop_metric[back(back(q, i, NU_MAX), j, NU_MAX)];
            first_label[i][j]   = branch_label[back(q, i, NU_MAX)][j];
            for (int memory = 1; memory < NU_MAX; memory++) begin
              if (nu == NU_W'(memory)) begin
                source_metric[i][j] = loop_metric[back(back(q, i, memory), j, memory)];
                first_label[i][j]   = branch_label[back(q, i, memory)][j];
              end
            end
            if (loop_single) begin
              source_metric[i][j] = loop_metric[back(q, i, NU_MAX)];
              for (int memory = 1; memory < NU_MAX; memory++) begin
                if (nu == NU_W'(memory)) source_metric[i][j] = loop_metric[back(q, i, memory)];
              end
            end
            first_cost[i][j] = loop_first_cost[first_label[i][j]];
            pair_cost[i][j]  = loop_pair_cost[first_label[i][j]][branch_label[q][i]];
          end
          second_cost[i] = loop_second_cost[branch_label[q][i]];
        end
      end

      rsc_acs_radix4 u_acs (
          .metric      (source_metric),
          .offset      (loop_offset),
          .mu_first    (loop_mu),
          .cost_first  (first_cost),
          .cost_sum    (pair_cost),
          .cost_second (second_cost),
          .tie_second  (tie_pred1[q]),
          .win_second  (next_win[q]),
          .survivor    (survivor[q]),
          .delta_second(loop_delta[q])
      );

      // The checkers read the second step's unclipped sums in the one-step base
      always_comb begin
        for (int i = 0; i < 2; i++) begin
          pm_t middle;
          middle = intermediate[back(q, i, NU_MAX)];
          for (int memory = 1; memory < NU_MAX; memory++) begin
            if (nu == NU_W'(memory)) middle = intermediate[back(q, i, memory)];
          end
          candidate_sum[q][i] = {1'b0, middle} + (PM_W + 1)'(second_cost[i]);
        end
      end
    end

    always_comb begin
      for (int m = 0; m < M_MAX; m++) begin
        intermediate[m] = loop_single ? loop_metric[m] - loop_offset : first_next[m] - loop_mu;
      end
    end

    // Find the minima of the next clock beside the loop. The first step's smallest survivor
    // is the smallest metric plus the smallest edge out of a state, and the loop's is the same
    // over its paths, limited by both clips.
    wide_t [M_MAX-1:0] first_leaf;
    wide_t [M_MAX-1:0] loop_leaf;
    wide_t first_least;
    wide_t loop_least;
    wide_t loop_base;
    wide_t loop_limit;
    pm_t next_minimum;

    always_comb begin
      for (int p = 0; p < M_MAX; p++) begin
        first_leaf[p] = active[p] ? wide_t'(first_metric[p]) + wide_t'(first_edge[p]) : '1;
        loop_leaf[p]  = active[p] ? wide_t'(loop_metric[p]) + wide_t'(loop_path[p]) : '1;
      end
      first_least = wide_minimum(first_leaf);
      if (first_least > wide_t'(PM_MAX)) first_least = wide_t'(PM_MAX);
      loop_base  = wide_t'(loop_offset) + wide_t'(loop_mu);
      loop_limit = wide_t'(PM_MAX) + wide_t'(loop_offset) + wide_t'(second_edge);
      if (loop_base < wide_t'(loop_offset) + wide_t'(second_edge)) begin
        loop_limit = wide_t'(PM_MAX) + loop_base;
      end
      loop_least = wide_minimum(loop_leaf);
      if (loop_limit < loop_least) loop_least = loop_limit;
      next_minimum = pm_t'(loop_least - loop_base);
      if (loop_single) begin
        mu = loop_first ? '0 : minimum - pending;
      end else begin
        mu = pm_t'(first_least) - loop_mu;
      end
      for (int q = 0; q < M_MAX; q++) begin
        next_metric[q] = survivor[q] - mu;
      end
    end

    // Register the step results
    always_ff @(posedge clk) begin
      if (cost_valid) begin
        stored <= survivor;
        pending <= mu;
        minimum <= next_minimum;
        first_survivor <= first_next;
        acs_win <= {next_win, first_win};
        acs_delta <= {loop_delta, first_delta};
      end
    end

    // Find the best state after each step
    pm_t unused_first_minimum;
    pm_t unused_loop_minimum;

    rsc_min_tree u_first_tree (
        .metric (first_survivor),
        .active (active),
        .minimum(unused_first_minimum),
        .index  (best_state[0])
    );

    rsc_min_tree u_loop_tree (
        .metric (stored),
        .active (active),
        .minimum(unused_loop_minimum),
        .index  (best_state[1])
    );
  end

  // Count the flush steps after the trellis end, up to STEPS a clock
  logic [FLUSH_W-1:0] flush_count;
  logic [STEPS-1:0] flush_take;
  logic flush_step;
  logic last_end;
  state_t latest_state;
  logic [STEPS-1:0] flush_win;

  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      flush_take[s] = acs_flush && flush_count > FLUSH_W'(s);
    end
    flush_step = flush_take[0];
    last_end   = acs_end[0];
    for (int s = 1; s < STEPS; s++) begin
      if (acs_step[s]) last_end = acs_end[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_count <= '0;
      read_valid  <= '0;
    end else begin
      if (acs_valid) begin
        flush_count <= last_end ? FLUSH_W'(FLUSH_STEPS) : '0;
      end else if (flush_step) begin
        flush_count <= flush_count - FLUSH_W'($countones(flush_take));
      end
      read_valid <= acs_step | flush_take;
    end
  end

  // Walk the flush path from the latest read state. Flush step s leaves the state s edges down the
  // path, whose upper bit picks the predecessor that every survivor is forced onto.
  function automatic state_t walk(state_t state, int unsigned edges, state_t mask);
    return (state << edges) & mask;
  endfunction

  function automatic logic upper_bit(state_t state, logic [NU_W-1:0] memory);
    unique case (memory)
      NU_W'(1): return state[0];
      NU_W'(2): return state[1];
      NU_W'(3): return state[2];
      default:  return state[3];
    endcase
  endfunction

  assign latest_state = read_state[STEPS-1];

  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      flush_win[s] = upper_bit(walk(latest_state, s, state_mask), nu);
    end
  end

  // Pick the best state of each step, or walk the flush path. A position without a step takes
  // the state before it, so the last position always holds the latest state.
  state_t [STEPS-1:0] next_read;
  state_t carry_state;

  always_comb begin
    carry_state = read_state[0];
    for (int s = 0; s < STEPS; s++) begin
      if (acs_valid && acs_step[s]) begin
        carry_state = (acs_end[s] && mode == MODE_OUTER) ? '0 : best_state[s];
      end else if (!acs_valid && (flush_take[s] || s == 0)) begin
        carry_state = walk(latest_state, s + 1, state_mask);
      end
      next_read[s] = carry_state;
    end
  end

  always_ff @(posedge clk) begin
    if (acs_valid || flush_step) begin
      read_state <= next_read;
    end
  end

  // A flush step forces every survivor onto the path from the end state through (q << 1) and
  // sets the difference to 63. The next read state then exits the next older stage of the end
  // state, and its reliabilities pass unchanged, so the exchange needs no stage select.
  assign xchg_step  = acs_step;
  assign xchg_flush = flush_take;
  assign xchg_first = acs_step & acs_start;

  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      for (int q = 0; q < M_MAX; q++) begin
        xchg_win[s][q]   = acs_valid ? acs_win[s][q] : flush_win[s];
        xchg_delta[s][q] = acs_valid ? acs_delta[s][q] : rel_t'(REL_MAX);
      end
    end
  end

endmodule
