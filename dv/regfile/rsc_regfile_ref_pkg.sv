// Register file reference computations

package rsc_regfile_ref_pkg;

  import rsc_pkg::*;

  localparam int WARMUP_INNER = 32;
  localparam int WARMUP_OUTER = 64;

  function automatic int crc_length(crc_len_e code);
    case (code)
      CRC_16:  return 16;
      CRC_24:  return 24;
      CRC_32:  return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int kept_count(slot_cfg_t cfg, int step);
    int phase;
    phase = step % int'(cfg.punct_period);
    return int'(cfg.punct_mask[2*phase]) + int'(cfg.punct_mask[2*phase+1]);
  endfunction

  // Kept bits over K + 4 steps, 0 when K or the period is out of range
  function automatic int kept_total(slot_cfg_t cfg);
    int total;
    total = 0;
    if (cfg.punct_period < 4'd1 || int'(cfg.punct_period) > PUNCT_P_MAX || int'(cfg.k) > K_MAX)
      return 0;
    for (int step = 0; step < int'(cfg.k) + TAIL_STEPS; step++) total += kept_count(cfg, step);
    return total;
  endfunction

  function automatic bit slot_legal(slot_cfg_t cfg, int n);
    int period;
    int kappa;
    period = int'(cfg.punct_period);
    if (int'(cfg.k) < K_MIN || int'(cfg.k) > K_MAX || int'(cfg.k) <= crc_length(cfg.crc_len))
      return 1'b0;
    if (period < 1 || period > PUNCT_P_MAX) return 1'b0;
    if ((32'(cfg.punct_mask) >> (2 * period)) != 0) return 1'b0;
    kappa = 0;
    for (int p = 0; p < period; p++) begin
      if (cfg.punct_mask[2*p+:2] == 2'b00) return 1'b0;
      kappa += int'(cfg.punct_mask[2*p]) + int'(cfg.punct_mask[2*p+1]);
    end
    if (5 * period > 4 * kappa) return 1'b0;
    if (int'(cfg.qpp_f1) >= n || int'(cfg.qpp_f2) >= n) return 1'b0;
    return cfg.scale <= SCALE_W'(SCALE_ONE) && cfg.algorithm <= ALG_MAX_LOG_MAP;
  endfunction

  // Only K, the period and the mask shape a captured frame, so only they retire its generation
  function automatic bit frame_shape_changed(slot_cfg_t active, slot_cfg_t next);
    return next.k != active.k || next.punct_period != active.punct_period ||
        next.punct_mask != active.punct_mask;
  endfunction

  function automatic longint qpp(longint index, longint f1, longint f2, longint n);
    return (f1 * index + f2 * ((index * index) % n)) % n;
  endfunction

  // Expected derived values; fields past n, w, valid and s_divides_n are zero for a slot no job can use
  function automatic slot_derived_t derive(slot_cfg_t cfg, int engines);
    slot_derived_t d;
    int n;
    int w;
    int steps;
    int first[];
    int step_of[];
    int phase_of[];
    int index;

    d = '0;
    n = kept_total(cfg);
    w = n / engines;
    d.n = N_W'(n);
    d.w = W_W'(w);
    d.s_divides_n = (n != 0) && (n % engines == 0);
    d.valid = slot_legal(cfg, n);
    if (!(d.valid && d.s_divides_n)) return d;

    // Encoder differences
    d.enc_delta0 = N_W'((int'(cfg.qpp_f1) + int'(cfg.qpp_f2)) % n);
    d.enc_dd = N_W'((2 * int'(cfg.qpp_f2)) % n);

    // Kept-bit index of every step
    steps = int'(cfg.k) + TAIL_STEPS;
    first = new[steps];
    step_of = new[n];
    phase_of = new[n];
    index = 0;
    for (int s = 0; s < steps; s++) begin
      int phase;
      phase = s % int'(cfg.punct_period);
      first[s] = index;
      for (int b = 0; b < 2; b++) begin
        if (cfg.punct_mask[2*phase+b]) begin
          step_of[index]  = s;
          phase_of[index] = 2 * phase + b;
          index++;
        end
      end
    end

    // Per-lane interleaver and reader values
    for (int t = 0; t < engines; t++) begin
      longint position;
      longint pi_value;
      longint delta;
      int read_bit;
      int own;
      position = (longint'(t * w) - longint'(WARMUP_INNER) + longint'(n)) % longint'(n);
      pi_value = qpp(position, longint'(cfg.qpp_f1), longint'(cfg.qpp_f2), longint'(n));
      delta = (longint'(cfg.qpp_f1) + longint'(cfg.qpp_f2) * (2 * position + 1)) % longint'(n);
      d.qpp_bank_pi[t] = BANK_W'(pi_value / w);
      d.qpp_bank_delta[t] = BANK_W'(delta / w);
      if (t == 0) begin
        d.qpp_off_pi = W_W'(pi_value % w);
        d.qpp_off_delta = W_W'(delta % w);
      end
      read_bit = (t * w > WARMUP_OUTER) ? t * w - WARMUP_OUTER : 0;
      d.rd_step[t] = STEP_W'(step_of[read_bit]);
      d.rd_phase[t] = 4'(phase_of[read_bit]);
      own = 0;
      while (own < steps && first[own] < t * w) own++;
      d.own_step[t] = STEP_W'(own);
    end
    d.qpp_bank_dd = BANK_W'(((2 * int'(cfg.qpp_f2)) % n) / w);
    d.qpp_off_dd  = W_W'(((2 * int'(cfg.qpp_f2)) % n) % w);
    return d;
  endfunction

  // Renumbering of an edge table into the shift-register trellis
  function automatic trellis_t renumber(edge_t rows[EDGES_MAX], int nu, bit inner);
    trellis_t result;
    int states;
    int out_degree[M_MAX];
    int in_degree[M_MAX];
    int m_mask[M_MAX];
    int distance[M_MAX];
    int label[M_MAX];
    int first_index[M_MAX][2];
    bit loop;

    result = '0;
    result.nu = NU_W'(nu);
    if (nu < 1 || nu > NU_MAX) return result;
    states = 1 << nu;

    // Degrees, labels and the zero loop
    loop   = 1'b0;
    for (int q = 0; q < M_MAX; q++) begin
      out_degree[q] = 0;
      in_degree[q] = 0;
      m_mask[q] = 0;
      distance[q] = -1;
      label[q] = -1;
      first_index[q][0] = -1;
      first_index[q][1] = -1;
    end
    for (int e = 0; e < 2 * states; e++) begin
      if (int'(rows[e].q_start) >= states || int'(rows[e].q_end) >= states) return result;
      if (inner && rows[e].c[1]) return result;
      out_degree[rows[e].q_start]++;
      in_degree[rows[e].q_end]++;
      m_mask[rows[e].q_start] |= 1 << rows[e].m;
      if (rows[e].q_start == 0 && rows[e].q_end == 0) loop = 1'b1;
    end
    for (int q = 0; q < states; q++) begin
      if (out_degree[q] != 2 || in_degree[q] != 2 || m_mask[q] != 3) return result;
    end
    if (!loop) return result;

    // Distance to state 0
    distance[0] = 0;
    for (int level = 1; level <= nu; level++) begin
      for (int e = 0; e < 2 * states; e++) begin
        if (distance[rows[e].q_start] < 0 && distance[rows[e].q_end] == level - 1) begin
          distance[rows[e].q_start] = level;
        end
      end
    end
    for (int q = 0; q < states; q++) if (distance[q] < 0) return result;

    // Numbering from state 0
    label[0] = 0;
    for (int round = 0; round < nu; round++) begin
      for (int e = 0; e < 2 * states; e++) begin
        int a;
        int b;
        a = int'(rows[e].q_start);
        b = int'(rows[e].q_end);
        if (label[a] >= 0 && label[b] < 0) begin
          label[b] = ((label[a] << 1) | ((distance[b] == nu) ? 1 : 0)) & (states - 1);
        end
      end
    end
    for (int q = 0; q < states; q++) begin
      if (label[q] < 0) return result;
      for (int r = 0; r < q; r++) if (label[r] == label[q]) return result;
    end

    // Labels per end state and predecessor
    for (int e = 0; e < 2 * states; e++) begin
      int a;
      int b;
      int j;
      a = label[rows[e].q_start];
      b = label[rows[e].q_end];
      if (b != (((a << 1) | ((distance[rows[e].q_end] == nu) ? 1 : 0)) & (states - 1)))
        return result;
      j = a >> (nu - 1);
      if (first_index[b][j] >= 0) return result;
      first_index[b][j] = e;
    end
    for (int q = 0; q < states; q++) begin
      for (int j = 0; j < 2; j++) begin
        result.lab_m[q][j] = rows[first_index[q][j]].m;
        result.lab_c[q][j] = rows[first_index[q][j]].c;
      end
      result.tie_pred1[q] = first_index[q][1] < first_index[q][0];
    end

    // Inner table classes: refuse a feedforward table, keep a feedback one, check a general one
    if (inner) begin
      bit recursive;
      bit feedback;
      bit general;
      logic [NU_MAX-1:0] mask_a;
      logic [NU_MAX-1:0] mask_b;
      recursive = 1'b0;
      feedback = 1'b1;
      general = 1'b1;
      mask_a = '0;
      mask_b = '0;
      for (int q = 0; q < states; q++) begin
        for (int j = 0; j < 2; j++) begin
          int p;
          p = (q >> 1) | (j << (nu - 1));
          for (int k = 0; k < nu; k++) begin
            if (p == (1 << k) && result.lab_m[q][j] == 1'b0) begin
              mask_a[k] = 1'(q & 1);
              mask_b[k] = result.lab_c[q][j][0];
            end
          end
        end
      end
      for (int q = 0; q < states; q++) begin
        for (int j = 0; j < 2; j++) begin
          int   p;
          logic s;
          logic m;
          logic c;
          p = (q >> 1) | (j << (nu - 1));
          s = 1'(q & 1);
          m = result.lab_m[q][j];
          c = result.lab_c[q][j][0];
          if (s != m) recursive = 1'b1;
          if (c != s) feedback = 1'b0;
          if (s != (^(mask_a & NU_MAX'(p)) ^ m) || c != (^(mask_b & NU_MAX'(p)) ^ m))
            general = 1'b0;
        end
      end

      // A general table must answer a single 1 with a response that never ends
      if (recursive && general && !feedback) begin
        int walk;
        bit late_one;
        walk = 1;
        late_one = 1'b0;
        for (int step = 1; step < 2 * states; step++) begin
          if (step >= states && ^(mask_b & NU_MAX'(walk))) late_one = 1'b1;
          walk = ((walk << 1) | int'(^(mask_a & NU_MAX'(walk)))) & (states - 1);
        end
        general = late_one;
      end
      if (!recursive || !(feedback || general)) begin
        result = '0;
        result.nu = NU_W'(nu);
        return result;
      end
    end
    result.valid = 1'b1;
    return result;
  endfunction

endpackage
