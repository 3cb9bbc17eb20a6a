// Metric manager against single steps

module rsc_metric_steps_fchk
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input siso_mode_e                             siso_mode,
    input logic       [ NU_W-1:0]                 siso_nu,
    input logic       [M_MAX-1:0]                 siso_tie_pred1,
    input logic       [M_MAX-1:0][      1:0]      siso_lab_m,
    input logic       [M_MAX-1:0][      1:0][1:0] siso_lab_c,
    input logic       [STEPS-1:0]                 siso_valid,
    input logic       [STEPS-1:0]                 siso_first,
    input logic       [STEPS-1:0]                 siso_known_start,
    input llr_t       [STEPS-1:0]                 siso_llr_a,
    input llr_t       [STEPS-1:0]                 siso_llr_b,
    input logic       [M_MAX-1:0]                 active,
    input logic       [STEPS-1:0]                 xchg_step,
    input logic       [STEPS-1:0][M_MAX-1:0]      xchg_win,
    input rel_t       [STEPS-1:0][M_MAX-1:0]      xchg_delta,
    input state_t     [STEPS-1:0]                 best_state,
    input logic       [M_MAX-1:0]                 next_win,
    input pm_t        [M_MAX-1:0]                 survivor,
    input pm_t                                    mu,
    input pm_t        [M_MAX-1:0]                 metric
);

  localparam int unsigned LABELS = 4;

  typedef logic [PM_W:0] sum_t;

  // Register the table and the steps at the manager's boundary
  siso_mode_e mode;
  logic [NU_W-1:0] nu;
  logic [M_MAX-1:0] tie_pred1;
  logic [M_MAX-1:0][1:0] lab_m;
  logic [M_MAX-1:0][1:0][1:0] lab_c;
  logic [STEPS-1:0] step_valid;
  logic [STEPS-1:0] step_first;
  logic [STEPS-1:0] step_known_start;
  llr_t [STEPS-1:0] step_llr_a;
  llr_t [STEPS-1:0] step_llr_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= '0;
    end else begin
      step_valid <= siso_valid;
    end
    mode <= siso_mode;
    nu <= siso_nu;
    tie_pred1 <= siso_tie_pred1;
    lab_m <= siso_lab_m;
    lab_c <= siso_lab_c;
    step_first <= siso_first;
    step_known_start <= siso_known_start;
    step_llr_a <= siso_llr_a;
    step_llr_b <= siso_llr_b;
  end

  // Predecessor j of state q in the trellis of the current size
  function automatic int unsigned back(int unsigned q, int unsigned j);
    return ((q >> 1) | (j << (nu - 1))) & (M_MAX - 1);
  endfunction

  // Register the steps, their label costs and the labels, as the manager does
  logic [STEPS-1:0] cost_step;
  logic [STEPS-1:0] cost_first;
  logic [STEPS-1:0] cost_known;
  logic [STEPS-1:0][LABELS-1:0][LLR_W-1:0] cost;
  logic [M_MAX-1:0][1:0][1:0] label;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_step <= '0;
    end else begin
      cost_step <= step_valid;
    end
    cost_first <= step_first;
    cost_known <= step_known_start;
    for (int s = 0; s < STEPS; s++) begin
      for (int l = 0; l < LABELS; l++) begin
        cost[s][l] <= label_cost(2'(l), step_llr_a[s], step_llr_b[s]);
      end
    end
    for (int q = 0; q < M_MAX; q++) begin
      for (int j = 0; j < 2; j++) begin
        label[q][j] <= (mode == MODE_OUTER) ? lab_c[q][j] : {lab_m[q][j], lab_c[q][j][0]};
      end
    end
  end

  // Take the clock's steps one at a time, each with its own clip and minimum, as the Decoding
  // algorithm defines them. A step counts only inside a window started at the current trellis
  // size, because the states outside a smaller trellis hold no defined metric, so a new size
  // closes the window.
  logic                          window_open;
  logic   [ NU_W-1:0]            window_nu;
  pm_t    [M_MAX-1:0]            single_metric_q;

  pm_t    [  STEPS:0][M_MAX-1:0] single_metric;
  logic   [  STEPS:0]            open;
  logic   [STEPS-1:0]            checked;
  pm_t    [STEPS-1:0][M_MAX-1:0] single_previous;
  pm_t    [STEPS-1:0]            single_minimum;
  logic   [STEPS-1:0][M_MAX-1:0] single_win;
  rel_t   [STEPS-1:0][M_MAX-1:0] single_delta;
  state_t [STEPS-1:0]            single_best;

  always_comb begin
    single_metric[0] = single_metric_q;
    open[0] = window_open && window_nu == nu;
    single_win = '0;
    single_delta = '0;
    single_best = '0;
    for (int s = 0; s < STEPS; s++) begin
      pm_t [M_MAX-1:0] previous;
      pm_t minimum;
      pm_t best;

      single_metric[s+1] = single_metric[s];
      open[s+1] = open[s] || (cost_step[s] && cost_first[s]);
      checked[s] = cost_step[s] && open[s+1];
      previous = single_metric[s];
      if (cost_first[s]) begin
        for (int q = 0; q < M_MAX; q++) begin
          previous[q] = (q == 0 || !cost_known[s]) ? '0 : pm_t'(PM_MAX);
        end
      end
      minimum = pm_t'(PM_MAX);
      for (int q = 0; q < M_MAX; q++) begin
        if (active[q] && previous[q] < minimum) minimum = previous[q];
      end
      single_previous[s] = previous;
      single_minimum[s] = minimum;
      best = pm_t'(PM_MAX);
      for (int q = 0; q < M_MAX; q++) begin
        if (active[q]) begin
          pm_t [1:0] candidate;
          sum_t sum;
          pm_t gap;
          logic win;

          for (int j = 0; j < 2; j++) begin
            sum = sum_t'(previous[back(q, j)]) + sum_t'(cost[s][label[q][j]]);
            candidate[j] = sum[PM_W] ? pm_t'(PM_MAX) : sum[PM_W-1:0];
          end
          if (candidate[0] == candidate[1]) begin
            win = tie_pred1[q];
          end else begin
            win = candidate[1] < candidate[0];
          end
          gap = win ? candidate[0] - candidate[1] : candidate[1] - candidate[0];
          single_win[s][q] = win;
          single_delta[s][q] = (gap > pm_t'(REL_MAX)) ? rel_t'(REL_MAX) : gap[REL_W-1:0];
          if (cost_step[s]) single_metric[s+1][q] = candidate[win] - minimum;
          if (single_metric[s+1][q] < best) begin
            best = single_metric[s+1][q];
            single_best[s] = state_t'(q);
          end
        end
      end
    end
  end

  // Register the results beside the manager's own
  logic [STEPS-1:0] acs_checked;
  logic [STEPS-1:0] acs_step;
  logic [STEPS-1:0][M_MAX-1:0] acs_win;
  rel_t [STEPS-1:0][M_MAX-1:0] acs_delta;
  state_t [STEPS-1:0] acs_best;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      acs_checked <= '0;
      acs_step <= '0;
    end else begin
      acs_step <= cost_step;
      acs_checked <= checked;
      if (|cost_step) begin
        window_open <= open[STEPS];
        if (|(cost_step & cost_first)) window_nu <= nu;
      end else if (window_nu != nu) begin
        window_open <= 1'b0;
      end
    end
    if (|cost_step) single_metric_q <= single_metric[STEPS];
    acs_win   <= single_win;
    acs_delta <= single_delta;
    acs_best  <= single_best;
  end

  // Compare the metrics of the window's trellis while it lasts, and the results of every step.
  // The best state is compared only while the trellis is still that of its step, because a new
  // table may arrive as the results leave.
  logic same_trellis;
  logic window_valid;
  logic [M_MAX-1:0] metric_equal;
  logic [STEPS-1:0] best_equal;
  logic [STEPS-1:0][M_MAX-1:0] win_equal;
  logic [STEPS-1:0][M_MAX-1:0] delta_equal;

  always_comb begin
    same_trellis = window_nu == nu;
    window_valid = window_open && same_trellis;
    for (int q = 0; q < M_MAX; q++) begin
      metric_equal[q] = !active[q] || metric[q] == single_metric_q[q];
    end
    for (int s = 0; s < STEPS; s++) begin
      best_equal[s] = !same_trellis || best_state[s] == acs_best[s];
      for (int q = 0; q < M_MAX; q++) begin
        win_equal[s][q]   = !same_trellis || !active[q] || xchg_win[s][q] == acs_win[s][q];
        delta_equal[s][q] = !same_trellis || !active[q] || xchg_delta[s][q] == acs_delta[s][q];
      end
    end
  end

  // Read the loop of the two-step manager by upward name. Between steps its registers must keep the
  // minimum of the stored metrics and stay above the deferred subtraction. Within the clock of a
  // step, its compare, minima and first step must give the single steps' values. The proof takes
  // these clock-level values as lemmas in tasks of their own, each from the registers' invariants.
  logic [M_MAX-1:0] loop_above;
  logic loop_minimum;
  logic [M_MAX-1:0] lemma_inputs;
  logic [M_MAX-1:0] lemma_compare;
  logic [M_MAX-1:0] lemma_middle;
  logic lemma_mu;
  logic lemma_minimum;
  logic [M_MAX-1:0] lemma_survivor;
  logic [M_MAX-1:0] lemma_decision;
  logic [M_MAX-1:0] lemma_first;

  if (STEPS == 1) begin : g_one_step
    assign loop_above = '1;
    assign loop_minimum = 1'b1;
    assign lemma_inputs = '1;
    assign lemma_compare = '1;
    assign lemma_middle = '1;
    assign lemma_mu = 1'b1;
    assign lemma_minimum = 1'b1;
    assign lemma_survivor = '1;
    assign lemma_decision = '1;
    assign lemma_first = '1;
  end else begin : g_two_steps
    int unsigned loop_step;
    logic loop_checked;
    logic first_checked;
    pm_t smallest;
    pm_t smallest_survivor;

    assign loop_step = cost_step[1] ? 1 : 0;
    assign loop_checked = checked[loop_step];
    assign first_checked = checked[0];

    // Check every state's compare against the same compare taken as two single steps
    for (genvar q = 0; q < M_MAX; q++) begin : g_state
      logic win;
      pm_t value;
      rel_t delta;
      pm_t [1:0] middle;
      pm_t [1:0] middle_single;
      logic usable;

      // Take the compare's inputs as the manager must give them: no source below the two
      // subtracted minima, and every pair cost the sum of its two step costs
      always_comb begin
        usable = 1'b1;
        for (int i = 0; i < 2; i++) begin
          middle_single[i] = single_previous[loop_step][back(q, i)];
          for (int j = 0; j < 2; j++) begin
            usable &= {1'b0, g_radix4.g_loop[q].source_metric[i][j]} >=
                {1'b0, g_radix4.loop_offset} + {1'b0, g_radix4.loop_mu};
            usable &= g_radix4.g_loop[q].pair_cost[i][j] ==
                (LLR_W + 1)'(g_radix4.g_loop[q].first_cost[i][j]) +
                (LLR_W + 1)'(g_radix4.g_loop[q].second_cost[i]);
          end
        end
      end

      rsc_acs_radix4_spec u_spec (
          .metric      (g_radix4.g_loop[q].source_metric),
          .offset      (g_radix4.loop_offset),
          .mu_first    (g_radix4.loop_mu),
          .cost_first  (g_radix4.g_loop[q].first_cost),
          .cost_second (g_radix4.g_loop[q].second_cost),
          .tie_second  (tie_pred1[q]),
          .win_second  (win),
          .survivor    (value),
          .delta_second(delta),
          .middle      (middle)
      );

      assign lemma_inputs[q] = !loop_checked || !active[q] || usable;
      assign lemma_compare[q] = !loop_checked || !active[q] || !usable ||
          (next_win[q] == win && survivor[q] == value && g_radix4.loop_delta[q] == delta);
      assign lemma_middle[q] = !loop_checked || !active[q] || middle == middle_single;
      assign lemma_survivor[q] = !loop_checked || !active[q] ||
          (survivor[q] >= mu && survivor[q] - mu == single_metric[STEPS][q]);
      assign lemma_decision[q] = !loop_checked || !active[q] ||
          (next_win[q] == single_win[loop_step][q] &&
           g_radix4.loop_delta[q] == single_delta[loop_step][q]);
      assign lemma_first[q] = !first_checked || !active[q] ||
          (g_radix4.first_win[q] == single_win[0][q] &&
           g_radix4.first_delta[q] == single_delta[0][q] &&
           g_radix4.first_next[q] >= single_minimum[0] &&
           g_radix4.first_next[q] - single_minimum[0] == single_metric[1][q]);
    end

    always_comb begin
      smallest = pm_t'(PM_MAX);
      smallest_survivor = pm_t'(PM_MAX);
      for (int q = 0; q < M_MAX; q++) begin
        if (active[q] && g_radix4.stored[q] < smallest) smallest = g_radix4.stored[q];
        if (active[q] && survivor[q] < smallest_survivor) smallest_survivor = survivor[q];
        loop_above[q] = !active[q] || g_radix4.stored[q] >= g_radix4.pending;
      end
    end

    assign loop_minimum = g_radix4.minimum == smallest;
    assign lemma_mu = !loop_checked || mu == single_minimum[loop_step];
    assign lemma_minimum = !loop_checked || g_radix4.next_minimum == smallest_survivor;
  end

`ifdef FORMAL
  f_steps_taken :
  assert property (@(posedge clk) !rst_n || xchg_step == acs_step);

  f_loop_minimum :
  assert property (@(posedge clk) !rst_n || !window_valid || loop_minimum);

  f_lemma_mu :
  assert property (@(posedge clk) !rst_n || lemma_mu);

  f_lemma_minimum :
  assert property (@(posedge clk) !rst_n || lemma_minimum);

  for (genvar q = 0; q < M_MAX; q++) begin : g_state
    f_metric_equal :
    assert property (@(posedge clk) !rst_n || !window_valid || metric_equal[q]);

    f_loop_above :
    assert property (@(posedge clk) !rst_n || !window_valid || loop_above[q]);

    f_lemma_inputs :
    assert property (@(posedge clk) !rst_n || lemma_inputs[q]);

    f_lemma_compare :
    assert property (@(posedge clk) !rst_n || lemma_compare[q]);

    f_lemma_middle :
    assert property (@(posedge clk) !rst_n || lemma_middle[q]);

    f_lemma_survivor :
    assert property (@(posedge clk) !rst_n || lemma_survivor[q]);

    f_lemma_decision :
    assert property (@(posedge clk) !rst_n || lemma_decision[q]);

    f_lemma_first :
    assert property (@(posedge clk) !rst_n || lemma_first[q]);
  end

  for (genvar s = 0; s < STEPS; s++) begin : g_step
    f_best_equal :
    assert property (@(posedge clk) !rst_n || !acs_checked[s] || best_equal[s]);

    for (genvar q = 0; q < M_MAX; q++) begin : g_state
      f_win_equal :
      assert property (@(posedge clk) !rst_n || !acs_checked[s] || win_equal[s][q]);

      f_delta_equal :
      assert property (@(posedge clk) !rst_n || !acs_checked[s] || delta_equal[s][q]);
    end
  end
`else
  a_steps_taken :
  assert property (@(posedge clk) disable iff (!rst_n) xchg_step == acs_step)
  else $error("exchange steps %b, steps taken %b", xchg_step, acs_step);

  a_loop_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) window_valid |-> loop_minimum)
  else $error("loop minimum not that of the stored metrics");

  a_lemma_mu :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_mu)
  else $error("second minimum %0d differs from the single steps", mu);

  a_lemma_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_minimum)
  else $error("minimum kept beside the loop is not the smallest survivor");

  for (genvar q = 0; q < M_MAX; q++) begin : g_state
    a_metric_equal :
    assert property (@(posedge clk) disable iff (!rst_n) window_valid |-> metric_equal[q])
    else $error("state %0d metric %0d, single steps give %0d", q, metric[q], single_metric_q[q]);

    a_loop_above :
    assert property (@(posedge clk) disable iff (!rst_n) window_valid |-> loop_above[q])
    else $error("state %0d stored metric below the deferred subtraction", q);

    a_lemma_inputs :
    assert property (@(posedge clk) disable iff (!rst_n) lemma_inputs[q])
    else $error("state %0d compare inputs below the subtracted minima", q);

    a_lemma_compare :
    assert property (@(posedge clk) disable iff (!rst_n) lemma_compare[q])
    else $error("state %0d two-step compare differs from two single compares", q);

    a_lemma_middle :
    assert property (@(posedge clk) disable iff (!rst_n) lemma_middle[q])
    else $error("state %0d middle metrics differ from the single steps", q);

    a_lemma_survivor :
    assert property (@(posedge clk) disable iff (!rst_n) lemma_survivor[q])
    else $error("state %0d survivor %0d differs from the single steps", q, survivor[q]);

    a_lemma_decision :
    assert property (@(posedge clk) disable iff (!rst_n) lemma_decision[q])
    else $error("state %0d loop decision differs from the single steps", q);

    a_lemma_first :
    assert property (@(posedge clk) disable iff (!rst_n) lemma_first[q])
    else $error("state %0d first step differs from the single steps", q);
  end

  for (genvar s = 0; s < STEPS; s++) begin : g_step
    a_best_equal :
    assert property (@(posedge clk) disable iff (!rst_n) acs_checked[s] |-> best_equal[s])
    else $error("step %0d best state %0d, single steps give %0d", s, best_state[s], acs_best[s]);

    for (genvar q = 0; q < M_MAX; q++) begin : g_state
      a_win_equal :
      assert property (@(posedge clk) disable iff (!rst_n) acs_checked[s] |-> win_equal[s][q])
      else
        $error(
            "step %0d state %0d decision %0d, single steps give %0d",
            s,
            q,
            xchg_win[s][q],
            acs_win[s][q]
        );

      a_delta_equal :
      assert property (@(posedge clk) disable iff (!rst_n) acs_checked[s] |-> delta_equal[s][q])
      else
        $error(
            "step %0d state %0d difference %0d, single steps give %0d",
            s,
            q,
            xchg_delta[s][q],
            acs_delta[s][q]
        );
    end
  end
`endif

endmodule

bind rsc_metric_manager rsc_metric_steps_fchk #(
    .STEPS(STEPS)
) u_metric_steps_fchk (
    .clk             (clk),
    .rst_n           (rst_n),
    .siso_mode       (siso_mode),
    .siso_nu         (siso_nu),
    .siso_tie_pred1  (siso_tie_pred1),
    .siso_lab_m      (siso_lab_m),
    .siso_lab_c      (siso_lab_c),
    .siso_valid      (siso_valid),
    .siso_first      (siso_first),
    .siso_known_start(siso_known_start),
    .siso_llr_a      (siso_llr_a),
    .siso_llr_b      (siso_llr_b),
    .active          (active),
    .xchg_step       (xchg_step),
    .xchg_win        (xchg_win),
    .xchg_delta      (xchg_delta),
    .best_state      (best_state),
    .next_win        (next_win),
    .survivor        (survivor),
    .mu              (mu),
    .metric          (metric)
);
