// Inner half schedule

module rsc_inner_sched
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned WORD_W = EXT_OFF_W - 1,
    localparam int unsigned SHIFT_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Half control
    input  logic                          start,
    input  logic                          kill,
    input  logic                          first_iter,
    input  logic                          known_starts,
    input  logic          [HALF_ID_W-1:0] half_id,
    input  slot_derived_t                 der,
    input  logic signed   [  SHIFT_W-1:0] start_shift,
    input  logic          [      W_W-1:0] start_offset,
    output logic                          done,
    output logic          [      N_W-1:0] corrected,

    // Channel LLR store, one port per step
    output logic [STEPS-1:0]          llr_req,
    output logic [STEPS-1:0][W_W-1:0] llr_offset,
    input  llr_t [STEPS-1:0][  S-1:0] llr_data,
    input  logic [STEPS-1:0][  S-1:0] llr_parity_err,

    // Prior reads from E_o2i
    output logic [STEPS-1:0][     S-1:0]                 o2i_req,
    output logic [STEPS-1:0][WORD_W-1:0]                 o2i_addr,
    input  logic [STEPS-1:0][     S-1:0][EXT_PAIR_W-1:0] o2i_rdata,
    input  logic [STEPS-1:0][     S-1:0][           1:0] o2i_parity_err,

    // Extrinsic writes to E_i2o
    output logic [STEPS-1:0][S-1:0]                 i2o_req,
    output logic [STEPS-1:0][S-1:0][    WORD_W-1:0] i2o_addr,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wdata,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wmask,

    // Inner-order extrinsic writes to E_o2i
    output logic [STEPS-1:0][S-1:0]                 ord_req,
    output logic [STEPS-1:0][S-1:0][    WORD_W-1:0] ord_addr,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] ord_wdata,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] ord_wmask,

    // Engine steps
    output logic [S-1:0][STEPS-1:0]                 step_valid,
    output logic [S-1:0][STEPS-1:0]                 step_first,
    output logic [S-1:0][STEPS-1:0]                 step_known,
    output logic [S-1:0][STEPS-1:0]                 step_last,
    output logic [S-1:0][STEPS-1:0]                 step_end,
    output logic [S-1:0]                            step_flush,
    output llr_t [S-1:0][STEPS-1:0]                 step_a,
    output llr_t [S-1:0][STEPS-1:0]                 step_b,
    output logic [S-1:0][STEPS-1:0][SISO_TAG_W-1:0] step_tag,

    // Engine results
    input logic [S-1:0][STEPS-1:0]                 res_valid,
    input logic [S-1:0][STEPS-1:0][SISO_TAG_W-1:0] res_tag,
    input logic [S-1:0][STEPS-1:0]                 res_hard,
    input logic [S-1:0][STEPS-1:0]                 res_hard_m,
    input llr_t [S-1:0][STEPS-1:0]                 res_ext,

    // Owned input decisions in step order
    output logic [S-1:0][STEPS-1:0] own_valid,
    output logic [S-1:0][STEPS-1:0] own_hard_m,

    // Parity errors
    output logic                     parity_err,
    output mem_id_e                  parity_mem,
    output logic    [AXI_ADDR_W-1:0] parity_addr
);

  localparam int unsigned WARMUP = TB_DEPTH;
  localparam int unsigned SWEEP_W = W_W + 1;
  localparam int unsigned FLUSH_CLOCKS = (TB_DEPTH - 1 + STEPS - 1) / STEPS;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_CLOCKS + 1);
  localparam int unsigned COUNT_W = $clog2(S * STEPS + 1);

  // Sweep position of the clock's first step, j = offset + shift * W
  logic run;
  logic [SWEEP_W-1:0] count;
  logic [SWEEP_W-1:0] count_end;
  logic signed [SHIFT_W-1:0] shift;
  logic [W_W-1:0] offset;
  logic [W_W:0] offset_next;
  logic [S-1:0] started;
  logic final_clock;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] qpp_bank;
  logic [STEPS-1:0][W_W-1:0] qpp_offset;
  logic qpp_active;
  logic [S-1:0][STEPS-1:0] lane_valid;
  logic [S-1:0][STEPS-1:0] lane_first;
  logic [S-1:0][STEPS-1:0] lane_first_pos;
  logic [S-1:0][STEPS-1:0] lane_end_pos;
  logic [S-1:0][STEPS-1:0] lane_stream_end;

  assign count_end   = SWEEP_W'(der.w) + SWEEP_W'(2 * WARMUP - 1);
  assign final_clock = count + SWEEP_W'(STEPS) > count_end;
  assign offset_next = {1'b0, offset} + (W_W + 1)'(STEPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run     <= 1'b0;
      count   <= '0;
      shift   <= '0;
      offset  <= '0;
      started <= '0;
    end else if (kill) begin
      run <= 1'b0;
    end else if (start) begin
      // Skip the warm-up reach when every window starts at its own segment, because no lane
      // takes a step there
      run     <= 1'b1;
      count   <= known_starts ? SWEEP_W'(WARMUP) : '0;
      shift   <= known_starts ? '0 : start_shift;
      offset  <= known_starts ? '0 : start_offset;
      started <= '0;
    end else if (run) begin
      count <= count + SWEEP_W'(STEPS);
      if (final_clock) begin
        run <= 1'b0;
      end
      if (offset_next >= {1'b0, der.w}) begin
        offset <= W_W'(offset_next - {1'b0, der.w});
        shift  <= shift + 1'b1;
      end else begin
        offset <= W_W'(offset_next);
      end
      for (int t = 0; t < S; t++) begin
        started[t] <= started[t] | (|lane_valid[t]);
      end
    end
  end

  // Interleaver addresses of the clock's steps
  rsc_qpp_gen #(
      .S    (S),
      .STEPS(STEPS)
  ) u_qpp (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (start),
      .advance         (run),
      .w               (der.w),
      .start_bank_pi   (der.qpp_bank_pi),
      .start_off_pi    (der.qpp_off_pi),
      .start_bank_delta(der.qpp_bank_delta),
      .start_off_delta (der.qpp_off_delta),
      .bank_dd         (der.qpp_bank_dd),
      .off_dd          (der.qpp_off_dd),
      .active          (qpp_active),
      .bank            (qpp_bank),
      .offset          (qpp_offset)
  );

  // Place every step of the clock. A step that passes the end of a segment moves to the next one.
  logic signed [SHIFT_W-1:0] step_shift[STEPS];
  logic [STEPS-1:0][W_W-1:0] step_offset;
  logic [STEPS-1:0] in_sweep;
  logic [STEPS-1:0] sweep_end;
  logic [STEPS-1:0] owned;
  logic [STEPS-1:0] final_pos;

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      logic [W_W:0] sum;
      sum = {1'b0, offset} + (W_W + 1)'(k);
      if (k != 0 && sum >= {1'b0, der.w}) begin
        step_offset[k] = W_W'(sum - {1'b0, der.w});
        step_shift[k]  = shift + 1'b1;
      end else begin
        step_offset[k] = W_W'(sum);
        step_shift[k]  = shift;
      end
      in_sweep[k]  = count + SWEEP_W'(k) <= count_end;
      sweep_end[k] = count + SWEEP_W'(k) == count_end;
      owned[k]     = step_shift[k] == '0;
      final_pos[k] = owned[k] && step_offset[k] == der.w - 1'b1;
    end
  end

  // Place each lane in the trellis. With known starts every window begins at its own segment.
  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic earlier;
      earlier = started[t];
      for (int k = 0; k < STEPS; k++) begin
        logic signed [SHIFT_W:0] segment;
        logic window_start;
        segment = (SHIFT_W + 1)'(t) + (SHIFT_W + 1)'(step_shift[k]);
        window_start = known_starts ? (step_shift[k] >= 0) : (segment >= 0);
        lane_valid[t][k] = run && in_sweep[k] && window_start && segment < (SHIFT_W + 1)'(S);
        lane_first[t][k] = lane_valid[t][k] && !earlier;
        lane_first_pos[t][k] = (known_starts ? (step_shift[k] == 0) : (segment == 0)) &&
            step_offset[k] == '0;
        lane_end_pos[t][k] = segment == (SHIFT_W + 1)'(S - 1) && step_offset[k] == der.w - 1'b1;
        lane_stream_end[t][k] = lane_valid[t][k] && (lane_end_pos[t][k] || sweep_end[k]);
        earlier |= lane_valid[t][k];
      end
    end
  end

  // Issue channel and prior reads, the first step on port A
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      llr_req[k]    = run && in_sweep[k];
      llr_offset[k] = step_offset[k];
      o2i_addr[k]   = WORD_W'(qpp_offset[k] >> 1);
      for (int b = 0; b < S; b++) begin
        o2i_req[k][b] = 1'b0;
        for (int t = 0; t < S; t++) begin
          if (lane_valid[t][k] && !first_iter && qpp_bank[k][t] == LANE_W'(b)) begin
            o2i_req[k][b] = 1'b1;
          end
        end
      end
    end
  end

  // Hold step flags for the read latency
  typedef struct packed {
    logic [S-1:0][STEPS-1:0]             valid;
    logic [STEPS-1:0][S-1:0]             o2i_req;
    logic [S-1:0][STEPS-1:0]             first;
    logic [S-1:0][STEPS-1:0]             known;
    logic [S-1:0][STEPS-1:0]             last;
    logic [S-1:0][STEPS-1:0]             stream_end;
    logic [STEPS-1:0]                    owned;
    logic [STEPS-1:0]                    final_step;
    logic                                zero_prior;
    logic [STEPS-1:0][LANE_W-1:0]        shift;
    logic [STEPS-1:0][S-1:0][LANE_W-1:0] bank;
    logic [STEPS-1:0][W_W-1:0]           qpp_offset;
    logic [STEPS-1:0][W_W-1:0]           offset;
  } read_stage_t;

  read_stage_t issued;
  read_stage_t [1:0] stage;
  logic [STEPS-1:0] s1_llr_req;
  logic [STEPS-1:0] s2_llr_req;
  logic [STEPS-1:0][LANE_W-1:0] issued_shift;

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      issued_shift[k] = LANE_W'(step_shift[k]);
    end
  end

  assign issued = '{
          valid: lane_valid,
          o2i_req: o2i_req,
          first: lane_first,
          known: lane_first & lane_first_pos,
          last: lane_valid & lane_end_pos,
          stream_end: lane_stream_end,
          owned: owned,
          final_step: final_pos,
          zero_prior: first_iter,
          shift: issued_shift,
          bank: qpp_bank,
          qpp_offset: qpp_offset,
          offset: step_offset
      };

  // Shift the read stages, the second one waiting while the stores register their data
  always_ff @(posedge clk) begin
    stage <= {stage[0], issued};
    // Clear only the flags
    if (!rst_n || kill) begin
      for (int i = 0; i < 2; i++) begin
        stage[i].valid   <= '0;
        stage[i].o2i_req <= '0;
      end
    end
  end

  // Follow the channel reads for their parity check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_llr_req <= '0;
      s2_llr_req <= '0;
    end else begin
      s1_llr_req <= kill ? '0 : llr_req;
      s2_llr_req <= kill ? '0 : s1_llr_req;
    end
  end

  // Route channel values by segment and priors through one crossbar per step
  llr_t [STEPS-1:0][S-1:0] step_prior;
  llr_t [S-1:0][STEPS-1:0] lane_chan;
  llr_t [S-1:0][STEPS-1:0] lane_prior;

  for (genvar k = 0; k < STEPS; k++) begin : g_xbar
    rsc_prior_xbar #(
        .S(S)
    ) u_xbar (
        .zero (stage[1].zero_prior),
        .lane (stage[1].qpp_offset[k][0]),
        .bank (stage[1].bank[k]),
        .rdata(o2i_rdata[k]),
        .prior(step_prior[k])
    );
  end

  always_comb begin
    for (int t = 0; t < S; t++) begin
      for (int k = 0; k < STEPS; k++) begin
        logic [LANE_W-1:0] source;
        source           = LANE_W'(t) + stage[1].shift[k];
        lane_chan[t][k]  = llr_data[k][source];
        lane_prior[t][k] = step_prior[k][t];
      end
    end
  end

  // Drop the step of every lane from a failing read until the next half. A channel read names
  // only its lowest failing bank, and the kill comes two clocks later, after the next step of a
  // lane whose first step was dropped.
  logic read_failed;
  logic halted;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      halted <= 1'b0;
    end else if (read_failed) begin
      halted <= 1'b1;
    end
  end

  // Present the steps of each lane to the engines
  logic [S-1:0][FLUSH_W-1:0] flush_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= '0;
      flush_left <= '0;
    end else begin
      step_valid <= (kill || read_failed || halted) ? '0 : stage[1].valid;
      for (int t = 0; t < S; t++) begin
        if (kill) begin
          flush_left[t] <= '0;
        end else if (|(step_valid[t] & step_last[t])) begin
          flush_left[t] <= FLUSH_W'(FLUSH_CLOCKS);
        end else if (flush_left[t] != '0) begin
          flush_left[t] <= flush_left[t] - 1'b1;
        end
      end
    end
  end

  // Flush after the trellis end, up to STEPS flush steps a clock
  always_comb begin
    for (int t = 0; t < S; t++) begin
      step_flush[t] = flush_left[t] != '0;
    end
  end

  // Register the step fields and tag
  always_ff @(posedge clk) begin
    step_first <= stage[1].first;
    step_known <= stage[1].known;
    step_last  <= stage[1].last;
    step_end   <= stage[1].stream_end;
    for (int t = 0; t < S; t++) begin
      for (int k = 0; k < STEPS; k++) begin
        inner_tag_t tag;
        tag = '0;
        tag.half_id = half_id;
        tag.owned = stage[1].owned[k];
        tag.final_step = stage[1].final_step[k];
        tag.chan_hard = lane_chan[t][k][LLR_W-1];
        tag.bank = known_starts ? BANK_W'(t) : BANK_W'(stage[1].bank[k][t]);
        tag.offset     = known_starts ? EXT_OFF_W'(stage[1].offset[k]) :
            EXT_OFF_W'(stage[1].qpp_offset[k]);
        // Carry the step of the pair in a spare bit, because results come back by step order
        // and not by port
        tag.spare[0] = 1'(k);
        step_a[t][k]   <= lane_prior[t][k];
        step_b[t][k]   <= lane_chan[t][k];
        step_tag[t][k] <= tag;
      end
    end
  end

  // Check parity of every word read
  logic [STEPS-1:0][S-1:0] llr_bad;
  logic [STEPS-1:0][S-1:0] o2i_bad;

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      for (int b = 0; b < S; b++) begin
        llr_bad[k][b] = s2_llr_req[k] && llr_parity_err[k][b];
        o2i_bad[k][b] = stage[1].o2i_req[k][b] && o2i_parity_err[k][b][stage[1].qpp_offset[k][0]];
      end
    end
  end

  assign read_failed = |{llr_bad, o2i_bad};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_err <= 1'b0;
    end else begin
      parity_err <= read_failed;
    end
  end

  // Report the lowest bank in error and then the earlier step, a channel error ahead of a prior
  // error
  always_ff @(posedge clk) begin
    parity_mem  <= MEM_FRAME;
    parity_addr <= '0;
    for (int b = S - 1; b >= 0; b--) begin
      for (int k = STEPS - 1; k >= 0; k--) begin
        if (o2i_bad[k][b]) begin
          parity_mem  <= MEM_EXT_O2I;
          parity_addr <= (AXI_ADDR_W'(b) << PAR_WORD_W) | AXI_ADDR_W'(stage[1].qpp_offset[k] >> 1);
        end
      end
    end
    for (int b = S - 1; b >= 0; b--) begin
      for (int k = STEPS - 1; k >= 0; k--) begin
        if (llr_bad[k][b]) begin
          parity_mem  <= MEM_FRAME;
          parity_addr <= (AXI_ADDR_W'(b) << PAR_WORD_W) | AXI_ADDR_W'(stage[1].offset[k]);
        end
      end
    end
  end

  // Take engine results of this half
  logic running;
  logic [S-1:0][STEPS-1:0] out_valid;
  logic [S-1:0][STEPS-1:0] out_mismatch;
  logic [S-1:0] out_final;
  logic [S-1:0] lane_done;
  inner_tag_t [S-1:0][STEPS-1:0] out_tag;
  llr_t [S-1:0][STEPS-1:0] out_ext;
  logic [S-1:0][STEPS-1:0] out_hard_m;
  logic inner_order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running     <= 1'b0;
      inner_order <= 1'b0;
    end else if (kill || done) begin
      running <= 1'b0;
    end else if (start) begin
      running     <= 1'b1;
      inner_order <= known_starts;
    end
  end

  inner_tag_t [S-1:0][STEPS-1:0] res_fields;

  assign res_fields = res_tag;

  // Keep owned results with the current half id
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      for (int t = 0; t < S; t++) begin
        for (int r = 0; r < STEPS; r++) begin
          out_valid[t][r] <= running && !kill && res_valid[t][r] &&
              res_fields[t][r].half_id == half_id && res_fields[t][r].owned;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < S; t++) begin
      for (int r = 0; r < STEPS; r++) begin
        out_tag[t][r]      <= res_fields[t][r];
        out_ext[t][r]      <= res_ext[t][r];
        out_hard_m[t][r]   <= res_hard_m[t][r];
        out_mismatch[t][r] <= res_hard[t][r] != res_fields[t][r].chan_hard;
      end
    end
  end

  // Write owned extrinsics through the port of their step to the bank in the tag, and to E_o2i
  // in inner order with known starts
  logic [STEPS-1:0][S-1:0] bank_req;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] bank_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] bank_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] bank_wmask;

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      for (int b = 0; b < S; b++) begin
        bank_req[k][b]   = 1'b0;
        bank_addr[k][b]  = '0;
        bank_wdata[k][b] = '0;
        bank_wmask[k][b] = '0;
        for (int t = 0; t < S; t++) begin
          for (int r = 0; r < STEPS; r++) begin
            if (out_valid[t][r] && out_tag[t][r].spare[0] == 1'(k) &&
                out_tag[t][r].bank == BANK_W'(b)) begin
              bank_req[k][b] = 1'b1;
              bank_addr[k][b] = WORD_W'(out_tag[t][r].offset >> 1);
              bank_wdata[k][b] = {out_ext[t][r], out_ext[t][r]};
              bank_wmask[k][b] = out_tag[t][r].offset[0] ? {{LLR_W{1'b1}}, {LLR_W{1'b0}}} :
                  {{LLR_W{1'b0}}, {LLR_W{1'b1}}};
            end
          end
        end
      end
    end
  end

  assign i2o_req    = inner_order ? '0 : bank_req;
  assign i2o_addr   = bank_addr;
  assign i2o_wdata  = bank_wdata;
  assign i2o_wmask  = bank_wmask;
  assign ord_req    = inner_order ? bank_req : '0;
  assign ord_addr   = bank_addr;
  assign ord_wdata  = bank_wdata;
  assign ord_wmask  = bank_wmask;
  assign own_valid  = out_valid;
  assign own_hard_m = out_hard_m;

  // Count corrected bits and wait for every lane's last owned result
  logic [COUNT_W-1:0] mismatches;

  always_comb begin
    mismatches = '0;
    for (int t = 0; t < S; t++) begin
      out_final[t] = 1'b0;
      for (int r = 0; r < STEPS; r++) begin
        mismatches = mismatches + COUNT_W'(out_valid[t][r] && out_mismatch[t][r]);
        out_final[t] |= out_valid[t][r] && out_tag[t][r].final_step;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected <= '0;
      lane_done <= '0;
      done      <= 1'b0;
    end else begin
      done <= running && !kill && !done && &(lane_done | out_final);
      if (start) begin
        corrected <= '0;
        lane_done <= '0;
      end else begin
        corrected <= corrected + N_W'(mismatches);
        lane_done <= lane_done | out_final;
      end
    end
  end

  // Inputs used only in part
  logic unused_der;
  assign unused_der = ^{der, qpp_active};

endmodule
