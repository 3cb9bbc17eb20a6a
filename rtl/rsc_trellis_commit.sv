// Edge table check and renumbering

module rsc_trellis_commit
  import rsc_pkg::*;
#(
    parameter bit INNER = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic                     start,
    input  logic     [     NU_W-1:0] nu,
    input  edge_t    [EDGES_MAX-1:0] edges,
    input  logic                     apply_ok,
    output logic                     busy,
    output logic                     load,
    output trellis_t                 trellis
);

  localparam int unsigned EDGE_INDEX_W = $clog2(EDGES_MAX);
  localparam int unsigned ROUND_W = NU_W;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DEGREE,
    ST_DEGREE_CHECK,
    ST_DISTANCE,
    ST_DISTANCE_CHECK,
    ST_LABEL,
    ST_LABEL_CHECK,
    ST_FILL,
    ST_CLASS,
    ST_IMPULSE,
    ST_WAIT
  } state_e;

  state_e state;

  // Per-state working arrays
  logic [M_MAX-1:0][1:0] out_count;
  logic [M_MAX-1:0][1:0] in_count;
  logic [M_MAX-1:0][1:0] m_seen;
  logic [M_MAX-1:0] known;
  logic [M_MAX-1:0] known_round;
  logic [M_MAX-1:0] state_class;
  logic [M_MAX-1:0][STATE_W-1:0] label;
  logic [M_MAX-1:0] labelled;
  logic [M_MAX-1:0] used;
  logic [M_MAX-1:0][1:0] filled;
  logic [M_MAX-1:0] work_tie;
  logic [M_MAX-1:0][1:0] work_m;
  logic [M_MAX-1:0][1:0][1:0] work_c;
  logic [M_MAX-1:0] present;
  logic has_loop;
  logic bad;

  logic [EDGE_INDEX_W-1:0] edge_index;
  logic [ROUND_W-1:0] round;
  logic [NU_W-1:0] nu_latched;

  // Current edge and derived indices
  edge_t current;
  logic [STATE_W-1:0] state_mask;
  logic [EDGE_INDEX_W-1:0] last_edge;
  logic in_range;
  logic nu_ok;
  logic [STATE_W-1:0] next_label;
  logic [STATE_W-1:0] start_label;
  logic [STATE_W-1:0] end_label;
  logic predecessor;
  logic last_round;
  logic reached;
  logic [M_MAX-1:0] known_next;

  // Inner table classes in the new numbering
  logic feedback_only;
  logic linear;
  logic recursive;
  logic outputs_differ;

  // Response to a single 1 from state 0
  logic [EDGE_INDEX_W-1:0] impulse_step;
  logic [STATE_W-1:0] impulse_state;
  logic impulse_seen;
  logic impulse_msb;
  logic impulse_input;
  logic impulse_late;
  logic impulse_out;
  logic impulse_odd_m;
  logic [STATE_W-1:0] impulse_low;
  logic [STATE_W-1:0] impulse_next;

  // Step the impulse walk
  always_comb begin
    impulse_msb   = impulse_state[nu_latched-1];
    impulse_input = (impulse_step == '0);
    impulse_low   = (impulse_state << 1) & state_mask;
    impulse_odd_m = work_m[impulse_low|STATE_W'(1)][impulse_msb];
    impulse_next  = impulse_low | STATE_W'(impulse_odd_m == impulse_input);
    impulse_out   = work_c[impulse_next][impulse_msb][0];
    impulse_late  = (impulse_step >> nu_latched) != '0;
  end

  // Decode the current edge against the latched nu
  always_comb begin
    current = edges[edge_index];
    nu_ok = (nu_latched >= NU_W'(1)) && (nu_latched <= NU_W'(NU_MAX));
    state_mask = STATE_W'((M_MAX'(1) << nu_latched) - 1'b1);
    last_edge = EDGE_INDEX_W'((2 << nu_latched) - 1);
    in_range = ((current.q_start & ~state_mask) == '0) && ((current.q_end & ~state_mask) == '0);
    start_label = label[current.q_start];
    end_label = label[current.q_end];
    next_label = ((start_label << 1) | STATE_W'(state_class[current.q_end])) & state_mask;
    predecessor = start_label[nu_latched-1];
    last_round = (round == nu_latched);
    for (int q = 0; q < M_MAX; q++) present[q] = ((STATE_W'(q) & ~state_mask) == '0);
    reached = known_round[current.q_end] && !known[current.q_start];
    known_next = known | (reached ? (M_MAX'(1) << current.q_start) : '0);
  end

  // Check each inner edge p_j -> q against the labels predicted from the unit vectors of (j, q)
  always_comb begin
    feedback_only = 1'b1;
    linear = 1'b1;
    recursive = 1'b0;
    outputs_differ = 1'b1;
    for (int q = 0; q < M_MAX; q++) begin
      for (int j = 0; j < 2; j++) begin
        logic predicted_m;
        logic predicted_c;
        predicted_m = (j == 1) ? work_m[0][1] : 1'b0;
        predicted_c = (j == 1) ? work_c[0][1][0] : 1'b0;
        for (int i = 0; i < NU_MAX; i++) begin
          if (q[i]) begin
            predicted_m ^= work_m[1<<i][0];
            predicted_c ^= work_c[1<<i][0][0];
          end
        end
        if (present[q]) begin
          if (work_c[q][j][0] != q[0]) feedback_only = 1'b0;
          if (work_m[q][j] != q[0]) recursive = 1'b1;
          if (work_m[q][j] != predicted_m || work_c[q][j][0] != predicted_c) linear = 1'b0;
          if (!q[0] && work_c[q][j][0] == work_c[q|1][j][0]) outputs_differ = 1'b0;
        end
      end
    end
  end

  // Run the degree, distance, numbering and label passes, one edge per clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      load <= 1'b0;
      trellis <= '0;
      out_count <= '0;
      in_count <= '0;
      m_seen <= '0;
      known <= '0;
      known_round <= '0;
      state_class <= '0;
      label <= '0;
      labelled <= '0;
      used <= '0;
      filled <= '0;
      work_tie <= '0;
      work_m <= '0;
      work_c <= '0;
      has_loop <= 1'b0;
      bad <= 1'b0;
      edge_index <= '0;
      round <= '0;
      nu_latched <= '0;
      impulse_step <= '0;
      impulse_state <= '0;
      impulse_seen <= 1'b0;
    end else begin
      load <= 1'b0;

      case (state)
        ST_IDLE: begin
          if (start) begin
            nu_latched <= nu;
            work_tie <= '0;
            work_m <= '0;
            work_c <= '0;
            out_count <= '0;
            in_count <= '0;
            m_seen <= '0;
            known <= M_MAX'(1);
            state_class <= '0;
            label <= '0;
            labelled <= M_MAX'(1);
            used <= M_MAX'(1);
            filled <= '0;
            has_loop <= 1'b0;
            bad <= 1'b0;
            edge_index <= '0;
            round <= NU_W'(1);
            state <= ST_DEGREE;
          end
        end

        // Count degrees and input labels
        ST_DEGREE: begin
          if (!nu_ok) begin
            bad   <= 1'b1;
            state <= ST_WAIT;
          end else begin
            if (!in_range || (INNER && current.c[1])) begin
              bad <= 1'b1;
            end else begin
              if (out_count[current.q_start] != 2'd3) begin
                out_count[current.q_start] <= out_count[current.q_start] + 1'b1;
              end
              if (in_count[current.q_end] != 2'd3) begin
                in_count[current.q_end] <= in_count[current.q_end] + 1'b1;
              end
              m_seen[current.q_start][current.m] <= 1'b1;
              if (current.q_start == '0 && current.q_end == '0) has_loop <= 1'b1;
            end
            edge_index <= edge_index + 1'b1;
            if (edge_index == last_edge) state <= ST_DEGREE_CHECK;
          end
        end

        ST_DEGREE_CHECK: begin
          for (int q = 0; q < M_MAX; q++) begin
            if (present[q] && (out_count[q] != 2'd2 || in_count[q] != 2'd2 || m_seen[q] != 2'b11)) begin
              bad <= 1'b1;
            end
          end
          if (!has_loop) bad <= 1'b1;
          known_round <= known;
          edge_index <= '0;
          state <= ST_DISTANCE;
        end

        // Reverse search, one round per distance. States first reached in the last round are class 1.
        ST_DISTANCE: begin
          if (bad) begin
            state <= ST_WAIT;
          end else begin
            known <= known_next;
            if (reached && last_round) state_class[current.q_start] <= 1'b1;
            edge_index <= edge_index + 1'b1;
            if (edge_index == last_edge) begin
              edge_index  <= '0;
              known_round <= known_next;
              if (last_round) state <= ST_DISTANCE_CHECK;
              else round <= round + 1'b1;
            end
          end
        end

        ST_DISTANCE_CHECK: begin
          if ((present & ~known) != '0) bad <= 1'b1;
          round <= NU_W'(1);
          state <= ST_LABEL;
        end

        // Forward numbering from state 0
        ST_LABEL: begin
          if (bad) begin
            state <= ST_WAIT;
          end else begin
            if (labelled[current.q_start] && !labelled[current.q_end]) begin
              if (used[next_label]) bad <= 1'b1;
              label[current.q_end] <= next_label;
              labelled[current.q_end] <= 1'b1;
              used[next_label] <= 1'b1;
            end
            edge_index <= edge_index + 1'b1;
            if (edge_index == last_edge) begin
              edge_index <= '0;
              if (last_round) state <= ST_LABEL_CHECK;
              else round <= round + 1'b1;
            end
          end
        end

        ST_LABEL_CHECK: begin
          if ((present & ~labelled) != '0) bad <= 1'b1;
          state <= ST_FILL;
        end

        // Check every edge against the shift-register rule and store its labels
        ST_FILL: begin
          if (bad) begin
            state <= ST_WAIT;
          end else begin
            if (end_label != next_label || filled[end_label][predecessor]) bad <= 1'b1;
            filled[end_label][predecessor] <= 1'b1;
            work_m[end_label][predecessor] <= current.m;
            work_c[end_label][predecessor] <= current.c;
            if (filled[end_label] == 2'b00) work_tie[end_label] <= predecessor;
            edge_index <= edge_index + 1'b1;
            if (edge_index == last_edge) state <= INNER ? ST_CLASS : ST_WAIT;
          end
        end

        // Refuse a feedforward inner code, then accept a feedback code or a general linear one
        ST_CLASS: begin
          impulse_step  <= '0;
          impulse_state <= '0;
          impulse_seen  <= 1'b0;
          if (!recursive || !(feedback_only || (linear && outputs_differ))) begin
            bad   <= 1'b1;
            state <= ST_WAIT;
          end else begin
            state <= feedback_only ? ST_WAIT : ST_IMPULSE;
          end
        end

        // Refuse a general code whose response to a single 1 has no 1 in steps M to 2M - 1.
        // The walk is on its cycle by step M and the cycle is at most M long, so a response
        // that is 0 there stays 0.
        ST_IMPULSE: begin
          impulse_state <= impulse_next;
          impulse_step  <= impulse_step + 1'b1;
          if (impulse_late && impulse_out) impulse_seen <= 1'b1;
          if (impulse_step == last_edge) begin
            if (!impulse_seen && !(impulse_late && impulse_out)) bad <= 1'b1;
            state <= ST_WAIT;
          end
        end

        // Hold the result until no job is in flight
        ST_WAIT: begin
          if (apply_ok) begin
            trellis.valid <= !bad;
            trellis.nu <= nu_latched;
            trellis.tie_pred1 <= bad ? '0 : work_tie;
            trellis.lab_m <= bad ? '0 : work_m;
            trellis.lab_c <= bad ? '0 : work_c;
            load <= 1'b1;
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  assign busy = (state != ST_IDLE);

endmodule
