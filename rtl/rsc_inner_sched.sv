// Inner half schedule

module rsc_inner_sched
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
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

    // Channel LLR store
    output logic           llr_req,
    output logic [W_W-1:0] llr_offset,
    input  llr_t [  S-1:0] llr_data,
    input  logic [  S-1:0] llr_parity_err,

    // Prior reads from E_o2i
    output logic [     S-1:0]                 o2i_req,
    output logic [WORD_W-1:0]                 o2i_addr,
    input  logic [     S-1:0][EXT_PAIR_W-1:0] o2i_rdata,
    input  logic [     S-1:0][           1:0] o2i_parity_err,

    // Extrinsic writes to E_i2o
    output logic [S-1:0]                 i2o_req,
    output logic [S-1:0][    WORD_W-1:0] i2o_addr,
    output logic [S-1:0][EXT_PAIR_W-1:0] i2o_wdata,
    output logic [S-1:0][EXT_PAIR_W-1:0] i2o_wmask,

    // Inner-order extrinsic writes to E_o2i
    output logic [S-1:0]                 ord_req,
    output logic [S-1:0][    WORD_W-1:0] ord_addr,
    output logic [S-1:0][EXT_PAIR_W-1:0] ord_wdata,
    output logic [S-1:0][EXT_PAIR_W-1:0] ord_wmask,

    // Engine steps
    output logic [S-1:0]                 step_valid,
    output logic [S-1:0]                 step_first,
    output logic [S-1:0]                 step_known,
    output logic [S-1:0]                 step_last,
    output logic [S-1:0]                 step_end,
    output logic [S-1:0]                 step_flush,
    output llr_t [S-1:0]                 step_a,
    output llr_t [S-1:0]                 step_b,
    output logic [S-1:0][SISO_TAG_W-1:0] step_tag,

    // Engine results
    input logic [S-1:0]                 res_valid,
    input logic [S-1:0][SISO_TAG_W-1:0] res_tag,
    input logic [S-1:0]                 res_hard,
    input logic [S-1:0]                 res_hard_m,
    input llr_t [S-1:0]                 res_ext,

    // Owned input decisions in step order
    output logic [S-1:0] own_valid,
    output logic [S-1:0] own_hard_m,

    // Parity errors
    output logic                     parity_err,
    output mem_id_e                  parity_mem,
    output logic    [AXI_ADDR_W-1:0] parity_addr
);

  localparam int unsigned WARMUP = TB_DEPTH;
  localparam int unsigned SWEEP_W = W_W + 1;
  localparam int unsigned FLUSH_W = $clog2(TB_DEPTH);

  // Sweep position, j = offset + shift * W
  logic run;
  logic [SWEEP_W-1:0] count;
  logic [SWEEP_W-1:0] count_end;
  logic signed [SHIFT_W-1:0] shift;
  logic [W_W-1:0] offset;
  logic [S-1:0] started;
  logic last_pos;
  logic [S-1:0][LANE_W-1:0] qpp_bank;
  logic [W_W-1:0] qpp_offset;
  logic qpp_active;

  logic [S-1:0] lane_valid;
  logic [S-1:0] lane_first_pos;
  logic [S-1:0] lane_end_pos;
  logic [S-1:0] lane_stream_end;
  logic owned;
  logic final_pos;

  assign count_end = SWEEP_W'(der.w) + SWEEP_W'(2 * WARMUP - 1);
  assign last_pos  = count == count_end;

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
      run     <= 1'b1;
      count   <= '0;
      shift   <= start_shift;
      offset  <= start_offset;
      started <= '0;
    end else if (run) begin
      count <= count + 1'b1;
      if (last_pos) begin
        run <= 1'b0;
      end
      if (offset == der.w - 1'b1) begin
        offset <= '0;
        shift  <= shift + 1'b1;
      end else begin
        offset <= offset + 1'b1;
      end
      started <= started | lane_valid;
    end
  end

  // Interleaver addresses of the current position
  rsc_qpp_gen #(
      .S(S)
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

  // Place each lane in the trellis. With known starts every window begins at its own segment.
  assign owned     = shift == '0;
  assign final_pos = owned && offset == der.w - 1'b1;

  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic signed [SHIFT_W:0] segment;
      logic window_start;
      segment = (SHIFT_W + 1)'(t) + (SHIFT_W + 1)'(shift);
      window_start = known_starts ? (shift >= 0) : (segment >= 0);
      lane_valid[t] = run && window_start && segment < (SHIFT_W + 1)'(S);
      lane_first_pos[t] = (known_starts ? (shift == 0) : (segment == 0)) && offset == '0;
      lane_end_pos[t] = segment == (SHIFT_W + 1)'(S - 1) && offset == der.w - 1'b1;
      lane_stream_end[t] = lane_valid[t] && (lane_end_pos[t] || last_pos);
    end
  end

  // Issue channel and prior reads
  assign llr_req    = run;
  assign llr_offset = offset;
  assign o2i_addr   = WORD_W'(qpp_offset >> 1);

  always_comb begin
    for (int b = 0; b < S; b++) begin
      o2i_req[b] = 1'b0;
      for (int t = 0; t < S; t++) begin
        if (lane_valid[t] && !first_iter && qpp_bank[t] == LANE_W'(b)) begin
          o2i_req[b] = 1'b1;
        end
      end
    end
  end

  // Hold step flags for the read latency
  typedef struct packed {
    logic [S-1:0]             valid;
    logic [S-1:0]             o2i_req;
    logic [S-1:0]             first;
    logic [S-1:0]             known;
    logic [S-1:0]             last;
    logic [S-1:0]             stream_end;
    logic                     owned;
    logic                     final_step;
    logic                     zero_prior;
    logic [LANE_W-1:0]        shift;
    logic [S-1:0][LANE_W-1:0] bank;
    logic [W_W-1:0]           qpp_offset;
    logic [W_W-1:0]           offset;
  } read_stage_t;

  read_stage_t issued;
  read_stage_t [1:0] stage;
  logic s1_llr_req;
  logic s2_llr_req;

  assign issued = '{
          valid: lane_valid,
          o2i_req: o2i_req,
          first: lane_valid & ~started,
          known: lane_valid & ~started & lane_first_pos,
          last: lane_valid & lane_end_pos,
          stream_end: lane_stream_end,
          owned: owned,
          final_step: final_pos,
          zero_prior: first_iter,
          shift: LANE_W'(shift),
          bank: qpp_bank,
          qpp_offset: qpp_offset,
          offset: offset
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
      s1_llr_req <= 1'b0;
      s2_llr_req <= 1'b0;
    end else begin
      s1_llr_req <= run && !kill;
      s2_llr_req <= s1_llr_req && !kill;
    end
  end

  // Route channel values by segment and priors through the crossbar
  llr_t [S-1:0] lane_chan;
  llr_t [S-1:0] lane_prior;

  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic [LANE_W-1:0] source;
      source       = LANE_W'(t) + stage[1].shift;
      lane_chan[t] = llr_data[source];
    end
  end

  rsc_prior_xbar #(
      .S(S)
  ) u_xbar (
      .zero (stage[1].zero_prior),
      .lane (stage[1].qpp_offset[0]),
      .bank (stage[1].bank),
      .rdata(o2i_rdata),
      .prior(lane_prior)
  );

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

  // Present one step per lane to the engines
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
        end else if (step_valid[t] && step_last[t]) begin
          flush_left[t] <= FLUSH_W'(TB_DEPTH - 1);
        end else if (flush_left[t] != '0) begin
          flush_left[t] <= flush_left[t] - 1'b1;
        end
      end
    end
  end

  // Flush after the trellis end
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
      inner_tag_t tag;
      tag            = '0;
      tag.half_id    = half_id;
      tag.owned      = stage[1].owned;
      tag.final_step = stage[1].final_step;
      tag.chan_hard  = lane_chan[t][LLR_W-1];
      tag.bank       = known_starts ? BANK_W'(t) : BANK_W'(stage[1].bank[t]);
      tag.offset     = known_starts ? EXT_OFF_W'(stage[1].offset) : EXT_OFF_W'(stage[1].qpp_offset);
      step_a[t]   <= lane_prior[t];
      step_b[t]   <= lane_chan[t];
      step_tag[t] <= tag;
    end
  end

  // Check parity of every word read
  logic [S-1:0] llr_bad;
  logic [S-1:0] o2i_bad;

  always_comb begin
    for (int b = 0; b < S; b++) begin
      llr_bad[b] = s2_llr_req && llr_parity_err[b];
      o2i_bad[b] = stage[1].o2i_req[b] && o2i_parity_err[b][stage[1].qpp_offset[0]];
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

  // Report the lowest bank in error, a channel error ahead of a prior error
  always_ff @(posedge clk) begin
    parity_mem  <= MEM_FRAME;
    parity_addr <= '0;
    for (int b = S - 1; b >= 0; b--) begin
      if (o2i_bad[b]) begin
        parity_mem  <= MEM_EXT_O2I;
        parity_addr <= (AXI_ADDR_W'(b) << PAR_WORD_W) | AXI_ADDR_W'(stage[1].qpp_offset >> 1);
      end
    end
    for (int b = S - 1; b >= 0; b--) begin
      if (llr_bad[b]) begin
        parity_mem  <= MEM_FRAME;
        parity_addr <= (AXI_ADDR_W'(b) << PAR_WORD_W) | AXI_ADDR_W'(stage[1].offset);
      end
    end
  end

  // Take engine results of this half
  logic running;
  logic [S-1:0] out_valid;
  logic [S-1:0] out_mismatch;
  logic [S-1:0] out_final;
  logic [S-1:0] lane_done;
  inner_tag_t [S-1:0] out_tag;
  llr_t [S-1:0] out_ext;
  logic [S-1:0] out_hard_m;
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

  inner_tag_t [S-1:0] res_fields;

  assign res_fields = res_tag;

  // Keep owned results with the current half id
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      for (int t = 0; t < S; t++) begin
        out_valid[t] <= running && !kill && res_valid[t] && res_fields[t].half_id == half_id &&
            res_fields[t].owned;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < S; t++) begin
      out_tag[t]      <= res_fields[t];
      out_ext[t]      <= res_ext[t];
      out_hard_m[t]   <= res_hard_m[t];
      out_mismatch[t] <= res_hard[t] != res_fields[t].chan_hard;
    end
  end

  // Write owned extrinsics to the bank in the tag, and to E_o2i in inner order with known starts
  logic [S-1:0] bank_req;

  always_comb begin
    for (int b = 0; b < S; b++) begin
      bank_req[b]  = 1'b0;
      i2o_addr[b]  = '0;
      i2o_wdata[b] = '0;
      i2o_wmask[b] = '0;
      for (int t = 0; t < S; t++) begin
        if (out_valid[t] && out_tag[t].bank == BANK_W'(b)) begin
          bank_req[b] = 1'b1;
          i2o_addr[b] = WORD_W'(out_tag[t].offset >> 1);
          i2o_wdata[b] = {out_ext[t], out_ext[t]};
          i2o_wmask[b] = out_tag[t].offset[0] ? {{LLR_W{1'b1}}, {LLR_W{1'b0}}} :
              {{LLR_W{1'b0}}, {LLR_W{1'b1}}};
        end
      end
    end
  end

  assign i2o_req    = inner_order ? '0 : bank_req;
  assign ord_req    = inner_order ? bank_req : '0;
  assign ord_addr   = i2o_addr;
  assign ord_wdata  = i2o_wdata;
  assign ord_wmask  = i2o_wmask;
  assign own_valid  = out_valid;
  assign own_hard_m = out_hard_m;

  // Count corrected bits and wait for every lane's last owned result
  logic [$clog2(S+1)-1:0] mismatches;

  always_comb begin
    mismatches = '0;
    for (int t = 0; t < S; t++) begin
      mismatches   = mismatches + ($clog2(S + 1))'(out_valid[t] && out_mismatch[t]);
      out_final[t] = out_valid[t] && out_tag[t].final_step;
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
