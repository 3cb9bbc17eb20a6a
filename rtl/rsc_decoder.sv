// Decode datapath

module rsc_decoder
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1
) (
    input logic                clk,
    input logic                rst_n,
          rsc_job_if.unit      job,
          rsc_llr_rd_if.reader llr,
          rsc_axi_wr_if.client dma
);

  localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1;
  localparam int unsigned W_MAX = N_MAX / S;
  localparam int unsigned EXT_DEPTH = (W_MAX + 1) / 2;
  localparam int unsigned DEC_DEPTH = (W_MAX + DEC_WORD_W - 1) / DEC_WORD_W;
  localparam int unsigned DEC_ADDR_W = (DEC_DEPTH > 1) ? $clog2(DEC_DEPTH) : 1;
  localparam int unsigned WORD_W = EXT_OFF_W - 1;
  localparam int unsigned SHIFT_W = 5;

  // Engines of a lane
  localparam int unsigned ENGINE_SOVA = 0;
  localparam int unsigned ENGINE_MAP = 1;
  localparam int unsigned ENGINES = 2;

  // Wait eight idle clocks, because an engine reads its configuration up to six clocks after a step
  localparam int unsigned QUIET_CLOCKS = 8;
  localparam int unsigned QUIET_W = $clog2(QUIET_CLOCKS + 1);

  slot_derived_t der;
  slot_cfg_t cfg;

  assign der = job.slot_der;
  assign cfg = job.slot_cfg;

  // Iteration control
  siso_mode_e mode;
  logic [HALF_ID_W-1:0] half_id;
  logic first_iter;
  logic inner_start;
  logic outer_start;
  logic kill;
  logic feed_stop;
  logic feed_kill;
  logic engines_quiet;
  logic inner_done;
  logic [N_W-1:0] inner_corrected;
  logic [S-1:0] outer_lane_done;
  logic dec_buffer;
  logic signed [SHIFT_W-1:0] inner_shift;
  logic [W_W-1:0] inner_offset;
  logic signed [SHIFT_W-1:0] outer_shift;
  logic [W_W-1:0] outer_offset;
  logic pass_start;
  logic pass_compare;
  logic pass_busy;
  logic pass_done;
  logic pass_crc;
  logic pass_changed;
  logic pass_bus_err;
  axi_resp_e pass_bus_resp;
  logic [AXI_ADDR_W-1:0] pass_bus_addr;
  logic parity_err;
  mem_id_e parity_mem;
  logic [AXI_ADDR_W-1:0] parity_addr;
  mem_id_e ctrl_err_mem;
  logic [AXI_ADDR_W-1:0] ctrl_err_addr;

  rsc_iter_ctrl #(
      .S(S)
  ) u_iter_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job.start),
      .job_stop       (job.stop),
      .max_iter       (job.max_iter),
      .stop_mask      (job.stop_mask),
      .crc_len        (cfg.crc_len),
      .w              (der.w),
      .job_done       (job.done),
      .job_status     (job.done_status),
      .job_iters      (job.done_iters),
      .job_corrected  (job.done_corrected),
      .job_err_mem    (ctrl_err_mem),
      .job_err_addr   (ctrl_err_addr),
      .inner_shift    (inner_shift),
      .inner_offset   (inner_offset),
      .outer_shift    (outer_shift),
      .outer_offset   (outer_offset),
      .mode           (mode),
      .half_id        (half_id),
      .first_iter     (first_iter),
      .inner_start    (inner_start),
      .outer_start    (outer_start),
      .kill           (kill),
      .feed_stop      (feed_stop),
      .engines_quiet  (engines_quiet),
      .inner_done     (inner_done),
      .inner_corrected(inner_corrected),
      .outer_lane_done(outer_lane_done),
      .dec_buffer     (dec_buffer),
      .pass_start     (pass_start),
      .pass_compare   (pass_compare),
      .pass_busy      (pass_busy),
      .pass_done      (pass_done),
      .pass_crc       (pass_crc),
      .pass_changed   (pass_changed),
      .pass_bus_err   (pass_bus_err),
      .parity_err     (parity_err),
      .parity_mem     (parity_mem),
      .parity_addr    (parity_addr)
  );

  assign feed_kill = kill || feed_stop;

  // Start each segment in state 0 in iteration 1 if the inner output is not the shifted-in bit
  logic feedback_only;
  logic general_code;
  logic known_starts;

  always_comb begin
    feedback_only = 1'b1;
    for (int q = 0; q < M_MAX; q++) begin
      for (int j = 0; j < 2; j++) begin
        if ((q >> job.trellis_inner.nu) == 0 && job.trellis_inner.lab_c[q][j][0] != q[0]) begin
          feedback_only = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      general_code <= 1'b0;
    end else if (job.start) begin
      general_code <= !feedback_only;
    end
  end

  assign known_starts = general_code && first_iter;

  // Report the burst address of a bus error and the buffer of a frame error
  logic [AXI_ADDR_W-1:0] frame_buffer_bit;

  assign frame_buffer_bit = (ctrl_err_mem == MEM_FRAME) ?
      (AXI_ADDR_W'(llr.rec_buffer) << (PAR_WORD_W + PAR_BANK_W)) : '0;
  assign job.done_err_mem = ctrl_err_mem;
  assign job.done_err_resp = pass_bus_resp;
  assign job.done_err_addr = (job.done_status == ST_BUS_ERR) ? pass_bus_addr :
      (ctrl_err_addr | frame_buffer_bit);

  // Extrinsic arrays, port A for the first step of a clock
  logic [STEPS-1:0][S-1:0] o2i_req;
  logic [STEPS-1:0][S-1:0] o2i_we;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] o2i_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_wmask;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_rdata;
  logic [STEPS-1:0][S-1:0][1:0] o2i_parity_err;
  logic [STEPS-1:0][S-1:0] i2o_req;
  logic [STEPS-1:0][S-1:0] i2o_we;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] i2o_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wmask;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_rdata;
  logic [STEPS-1:0][S-1:0][1:0] i2o_parity_err;

  rsc_ext_mem #(
      .S    (S),
      .DEPTH(EXT_DEPTH),
      .STEPS(STEPS)
  ) u_e_o2i (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (o2i_req),
      .we        (o2i_we),
      .addr      (o2i_addr),
      .wdata     (o2i_wdata),
      .wmask     (o2i_wmask),
      .rdata     (o2i_rdata),
      .parity_err(o2i_parity_err)
  );

  rsc_ext_mem #(
      .S    (S),
      .DEPTH(EXT_DEPTH),
      .STEPS(STEPS)
  ) u_e_i2o (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (i2o_req),
      .we        (i2o_we),
      .addr      (i2o_addr),
      .wdata     (i2o_wdata),
      .wmask     (i2o_wmask),
      .rdata     (i2o_rdata),
      .parity_err(i2o_parity_err)
  );

  // Inner half
  logic [STEPS-1:0][S-1:0] in_o2i_req;
  logic [STEPS-1:0][WORD_W-1:0] in_o2i_addr;
  logic [STEPS-1:0][S-1:0] in_i2o_req;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] in_i2o_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] in_i2o_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] in_i2o_wmask;
  logic [STEPS-1:0][S-1:0] ord_req;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] ord_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] ord_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] ord_wmask;
  logic [S-1:0][STEPS-1:0] own_valid;
  logic [S-1:0][STEPS-1:0] own_hard_m;
  logic sched_done;
  logic [STEPS-1:0][S-1:0] llr_parity_err;
  logic [S-1:0][STEPS-1:0] in_valid;
  logic [S-1:0][STEPS-1:0] in_first;
  logic [S-1:0][STEPS-1:0] in_known;
  logic [S-1:0][STEPS-1:0] in_last;
  logic [S-1:0][STEPS-1:0] in_end;
  logic [S-1:0] in_flush;
  llr_t [S-1:0][STEPS-1:0] in_a;
  llr_t [S-1:0][STEPS-1:0] in_b;
  logic [S-1:0][STEPS-1:0][SISO_TAG_W-1:0] in_tag;
  logic [S-1:0][STEPS-1:0] res_valid;
  logic [S-1:0][STEPS-1:0][SISO_TAG_W-1:0] res_tag;
  logic [S-1:0][STEPS-1:0] res_hard_m;
  logic [S-1:0][STEPS-1:0] res_hard_c0;
  llr_t [S-1:0][STEPS-1:0] res_ext_a;
  llr_t [S-1:0][STEPS-1:0] res_ext_b;
  logic in_parity_err;
  mem_id_e in_parity_mem;
  logic [AXI_ADDR_W-1:0] in_parity_addr;

  // Split the channel parity error by port and bank
  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        llr_parity_err[p][b] = llr.rd_parity_err[p] && llr.rd_err_bank[p] == BANK_W'(b);
      end
    end
  end

  rsc_inner_sched #(
      .S    (S),
      .STEPS(STEPS)
  ) u_inner (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (inner_start),
      .kill          (feed_kill),
      .first_iter    (first_iter),
      .known_starts  (known_starts),
      .half_id       (half_id),
      .der           (der),
      .start_shift   (inner_shift),
      .start_offset  (inner_offset),
      .done          (sched_done),
      .corrected     (inner_corrected),
      .llr_req       (llr.rd_en),
      .llr_offset    (llr.rd_offset),
      .llr_data      (llr.rd_llr),
      .llr_parity_err(llr_parity_err),
      .o2i_req       (in_o2i_req),
      .o2i_addr      (in_o2i_addr),
      .o2i_rdata     (o2i_rdata),
      .o2i_parity_err(o2i_parity_err),
      .i2o_req       (in_i2o_req),
      .i2o_addr      (in_i2o_addr),
      .i2o_wdata     (in_i2o_wdata),
      .i2o_wmask     (in_i2o_wmask),
      .ord_req       (ord_req),
      .ord_addr      (ord_addr),
      .ord_wdata     (ord_wdata),
      .ord_wmask     (ord_wmask),
      .step_valid    (in_valid),
      .step_first    (in_first),
      .step_known    (in_known),
      .step_last     (in_last),
      .step_end      (in_end),
      .step_flush    (in_flush),
      .step_a        (in_a),
      .step_b        (in_b),
      .step_tag      (in_tag),
      .res_valid     (res_valid),
      .res_tag       (res_tag),
      .res_hard      (res_hard_c0),
      .res_hard_m    (res_hard_m),
      .res_ext       (res_ext_a),
      .own_valid     (own_valid),
      .own_hard_m    (own_hard_m),
      .parity_err    (in_parity_err),
      .parity_mem    (in_parity_mem),
      .parity_addr   (in_parity_addr)
  );

  // Boundary chain and correction pass
  logic [STEPS-1:0][S-1:0] pass_o2i_req;
  logic [STEPS-1:0][WORD_W-1:0] pass_o2i_addr;
  logic [STEPS-1:0][S-1:0] pass_i2o_req;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] pass_i2o_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] pass_i2o_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] pass_i2o_wmask;
  logic correct_done;
  logic correct_parity_err;
  mem_id_e correct_parity_mem;
  logic [AXI_ADDR_W-1:0] correct_parity_addr;

  rsc_inner_pass #(
      .S    (S),
      .STEPS(STEPS)
  ) u_correct (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (inner_start && known_starts),
      .start         (sched_done && known_starts),
      .kill          (feed_kill),
      .trellis       (job.trellis_inner),
      .der           (der),
      .done          (correct_done),
      .own_valid     (own_valid),
      .own_hard_m    (own_hard_m),
      .o2i_req       (pass_o2i_req),
      .o2i_addr      (pass_o2i_addr),
      .o2i_rdata     (o2i_rdata),
      .o2i_parity_err(o2i_parity_err),
      .i2o_req       (pass_i2o_req),
      .i2o_addr      (pass_i2o_addr),
      .i2o_wdata     (pass_i2o_wdata),
      .i2o_wmask     (pass_i2o_wmask),
      .parity_err    (correct_parity_err),
      .parity_mem    (correct_parity_mem),
      .parity_addr   (correct_parity_addr)
  );

  assign inner_done = known_starts ? correct_done : sched_done;

  // Outer half reader
  localparam int unsigned VALUES = 2 * STEPS;
  localparam int unsigned VALUE_W = $clog2(VALUES + 1);

  logic [S-1:0] lane_ready;
  logic [STEPS-1:0][S-1:0] out_i2o_req;
  logic [STEPS-1:0][WORD_W-1:0] out_i2o_addr;
  logic [S-1:0][VALUE_W-1:0] reserve;
  logic [S-1:0][VALUE_W-1:0] push_count;
  llr_t [S-1:0][VALUES-1:0] push_value;
  logic push_owned;
  logic [VALUES-1:0] push_final;
  logic read_failed;
  logic data_done;
  logic rd_parity_err;
  mem_id_e rd_parity_mem;
  logic [AXI_ADDR_W-1:0] rd_parity_addr;

  rsc_outer_reader #(
      .S    (S),
      .STEPS(STEPS)
  ) u_outer_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (outer_start),
      .kill          (feed_kill),
      .w             (der.w),
      .start_shift   (outer_shift),
      .start_offset  (outer_offset),
      .lane_ready    (lane_ready),
      .i2o_req       (out_i2o_req),
      .i2o_addr      (out_i2o_addr),
      .i2o_rdata     (i2o_rdata),
      .i2o_parity_err(i2o_parity_err),
      .reserve       (reserve),
      .push_count    (push_count),
      .push_value    (push_value),
      .push_owned    (push_owned),
      .push_final    (push_final),
      .read_failed   (read_failed),
      .data_done     (data_done),
      .parity_err    (rd_parity_err),
      .parity_mem    (rd_parity_mem),
      .parity_addr   (rd_parity_addr)
  );

  // Steps and results of one lane, step 0 of a clock first
  typedef struct packed {
    logic [STEPS-1:0]                 valid;
    logic [STEPS-1:0]                 first;
    logic [STEPS-1:0]                 known;
    logic [STEPS-1:0]                 last;
    logic [STEPS-1:0]                 stream_end;
    logic                             flush;
    llr_t [STEPS-1:0]                 llr_a;
    llr_t [STEPS-1:0]                 llr_b;
    logic [STEPS-1:0][SISO_TAG_W-1:0] tag;
  } lane_steps_t;

  typedef struct packed {
    logic [STEPS-1:0]                 valid;
    logic [STEPS-1:0][SISO_TAG_W-1:0] tag;
    logic [STEPS-1:0]                 hard_m;
    logic [STEPS-1:0][1:0]            hard_c;
    llr_t [STEPS-1:0]                 ext_a;
    llr_t [STEPS-1:0]                 ext_b;
  } lane_results_t;

  // Lane gearboxes and engines
  logic [STEPS-1:0][S-1:0] out_o2i_req;
  logic [STEPS-1:0][S-1:0][WORD_W-1:0] out_o2i_addr;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] out_o2i_wdata;
  logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] out_o2i_wmask;
  logic [S-1:0] dec_wr_req;
  logic [S-1:0][DEC_ADDR_W-1:0] dec_wr_addr;
  logic [S-1:0][DEC_WORD_W-1:0] dec_wr_data;
  logic [S-1:0] lane_busy;

  for (genvar t = 0; t < S; t++) begin : g_lane
    lane_steps_t gear;

    rsc_outer_gearbox #(
        .STEPS(STEPS)
    ) u_gearbox (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (outer_start),
        .kill        (feed_kill),
        .half_id     (half_id),
        .k           (cfg.k),
        .punct_period(cfg.punct_period),
        .punct_mask  (cfg.punct_mask),
        .rd_step     (der.rd_step[t]),
        .rd_phase    (der.rd_phase[t]),
        .ready       (lane_ready[t]),
        .reserve     (reserve[t]),
        .push_count  (push_count[t]),
        .push_value  (push_value[t]),
        .push_owned  (push_owned),
        .push_final  (push_final),
        .read_failed (read_failed),
        .data_done   (data_done),
        .step_valid  (gear.valid),
        .step_first  (gear.first),
        .step_known  (gear.known),
        .step_last   (gear.last),
        .step_end    (gear.stream_end),
        .step_flush  (gear.flush),
        .step_a      (gear.llr_a),
        .step_b      (gear.llr_b),
        .step_tag    (gear.tag)
    );

    // Take the steps of the running half
    lane_steps_t inner;
    lane_steps_t steps;

    assign inner = '{
            valid: in_valid[t],
            first: in_first[t],
            known: in_known[t],
            last: in_last[t],
            stream_end: in_end[t],
            flush: in_flush[t],
            llr_a: in_a[t],
            llr_b: in_b[t],
            tag: in_tag[t]
        };
    assign steps = (mode == MODE_OUTER) ? gear : inner;

    // Feed the engine of the job's algorithm alone, flush clocks only to the SOVA engine
    logic [ENGINES-1:0] selected;

    assign selected[ENGINE_SOVA] = cfg.algorithm != ALG_MAX_LOG_MAP;
    assign selected[ENGINE_MAP]  = cfg.algorithm == ALG_MAX_LOG_MAP;

    rsc_siso_if #(.STEPS(STEPS)) siso[ENGINES] ();

    for (genvar e = 0; e < ENGINES; e++) begin : g_feed
      assign siso[e].mode = mode;
      assign siso[e].rule = rel_rule_e'(cfg.algorithm[0]);
      assign siso[e].scale = cfg.scale;
      assign siso[e].trellis = (mode == MODE_OUTER) ? job.trellis_outer : job.trellis_inner;
      assign siso[e].in_valid = selected[e] ? steps.valid : '0;
      assign siso[e].in_first = siso[e].in_valid & steps.first;
      assign siso[e].in_known_start = siso[e].in_valid & steps.known;
      assign siso[e].in_last = siso[e].in_valid & steps.last;
      assign siso[e].in_end = siso[e].in_valid & steps.stream_end;
      assign siso[e].in_flush = (e == ENGINE_SOVA) && selected[e] && steps.flush;
      assign siso[e].kill = feed_kill;
      assign siso[e].in_llr_a = steps.llr_a;
      assign siso[e].in_llr_b = steps.llr_b;
      assign siso[e].in_tag = steps.tag;
    end

    rsc_siso_engine #(
        .STEPS(STEPS)
    ) u_engine (
        .clk  (clk),
        .rst_n(rst_n),
        .siso (siso[ENGINE_SOVA])
    );

    rsc_map_engine #(
        .STEPS(STEPS)
    ) u_map_engine (
        .clk  (clk),
        .rst_n(rst_n),
        .siso (siso[ENGINE_MAP])
    );

    // Hold off the next half while a step, a flush clock or a max-log-MAP drain is pending
    assign lane_busy[t] = |steps.valid || siso[ENGINE_SOVA].in_flush || siso[ENGINE_MAP].busy;

    // Take the results of the selected engine
    lane_results_t [ENGINES-1:0] engine_results;
    lane_results_t results;
    logic [STEPS-1:0] unused_hard_c1;
    logic unused_sova_busy;

    for (genvar e = 0; e < ENGINES; e++) begin : g_result
      assign engine_results[e] = '{
              valid: siso[e].out_valid,
              tag: siso[e].out_tag,
              hard_m: siso[e].out_hard_m,
              hard_c: siso[e].out_hard_c,
              ext_a: siso[e].out_ext_a,
              ext_b: siso[e].out_ext_b
          };
    end

    assign results = engine_results[selected[ENGINE_MAP]];
    assign res_valid[t] = results.valid;
    assign res_tag[t] = results.tag;
    assign res_hard_m[t] = results.hard_m;
    assign res_ext_a[t] = results.ext_a;
    assign res_ext_b[t] = results.ext_b;

    for (genvar i = 0; i < STEPS; i++) begin : g_hard_c
      assign res_hard_c0[t][i] = results.hard_c[i][0];
      assign unused_hard_c1[i] = results.hard_c[i][1];
    end

    assign unused_sova_busy = siso[ENGINE_SOVA].busy;

    // Lane results to its own banks
    logic [STEPS-1:0] lane_o2i_req;
    logic [STEPS-1:0][WORD_W-1:0] lane_o2i_addr;
    logic [STEPS-1:0][EXT_PAIR_W-1:0] lane_o2i_wdata;
    logic [STEPS-1:0][EXT_PAIR_W-1:0] lane_o2i_wmask;

    rsc_out_gearbox #(
        .STEPS    (STEPS),
        .DEC_DEPTH(DEC_DEPTH)
    ) u_out_gearbox (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (outer_start),
        .kill      (kill),
        .half_id   (half_id),
        .done      (outer_lane_done[t]),
        .res_valid (res_valid[t]),
        .res_tag   (res_tag[t]),
        .res_ext_a (res_ext_a[t]),
        .res_ext_b (res_ext_b[t]),
        .res_hard_m(res_hard_m[t]),
        .o2i_req   (lane_o2i_req),
        .o2i_addr  (lane_o2i_addr),
        .o2i_wdata (lane_o2i_wdata),
        .o2i_wmask (lane_o2i_wmask),
        .dec_req   (dec_wr_req[t]),
        .dec_addr  (dec_wr_addr[t]),
        .dec_wdata (dec_wr_data[t])
    );

    for (genvar p = 0; p < STEPS; p++) begin : g_port
      assign out_o2i_req[p][t]   = lane_o2i_req[p];
      assign out_o2i_addr[p][t]  = lane_o2i_addr[p];
      assign out_o2i_wdata[p][t] = lane_o2i_wdata[p];
      assign out_o2i_wmask[p][t] = lane_o2i_wmask[p];
    end
  end

  // Count clocks without a step or flush on any engine
  logic [QUIET_W-1:0] quiet_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_count <= '0;
    end else if (|lane_busy) begin
      quiet_count <= '0;
    end else if (!engines_quiet) begin
      quiet_count <= quiet_count + 1'b1;
    end
  end

  assign engines_quiet = quiet_count == QUIET_W'(QUIET_CLOCKS);

  // Join the users of each port, one at a time
  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        o2i_req[p][b] = in_o2i_req[p][b] || out_o2i_req[p][b] || ord_req[p][b] ||
            pass_o2i_req[p][b];
        o2i_we[p][b] = out_o2i_req[p][b] || ord_req[p][b];
        o2i_addr[p][b] = out_o2i_req[p][b] ? out_o2i_addr[p][b] : ord_req[p][b] ? ord_addr[p][b] :
            pass_o2i_req[p][b] ? pass_o2i_addr[p] : in_o2i_addr[p];
        o2i_wdata[p][b] = out_o2i_req[p][b] ? out_o2i_wdata[p][b] : ord_wdata[p][b];
        o2i_wmask[p][b] = out_o2i_req[p][b] ? out_o2i_wmask[p][b] : ord_wmask[p][b];
        i2o_req[p][b] = out_i2o_req[p][b] || in_i2o_req[p][b] || pass_i2o_req[p][b];
        i2o_we[p][b] = in_i2o_req[p][b] || pass_i2o_req[p][b];
        i2o_addr[p][b] = in_i2o_req[p][b] ? in_i2o_addr[p][b] :
            pass_i2o_req[p][b] ? pass_i2o_addr[p][b] : out_i2o_addr[p];
        i2o_wdata[p][b] = in_i2o_req[p][b] ? in_i2o_wdata[p][b] : pass_i2o_wdata[p][b];
        i2o_wmask[p][b] = in_i2o_req[p][b] ? in_i2o_wmask[p][b] : pass_i2o_wmask[p][b];
      end
    end
  end

  // Decision memory
  logic rd_req;
  logic rd_both;
  logic rd_buffer;
  logic [LANE_W-1:0] rd_bank;
  logic [DEC_ADDR_W-1:0] rd_addr;
  logic [DEC_WORD_W-1:0] rd_data;
  logic [DEC_WORD_W-1:0] rd_data_other;
  logic rd_dec_parity_err;
  logic rd_dec_parity_err_other;

  rsc_dec_mem #(
      .S    (S),
      .DEPTH(DEC_DEPTH)
  ) u_dec_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_buffer          (dec_buffer),
      .wr_req             (dec_wr_req),
      .wr_addr            (dec_wr_addr),
      .wr_data            (dec_wr_data),
      .rd_req             (rd_req),
      .rd_both            (rd_both),
      .rd_buffer          (rd_buffer),
      .rd_bank            (rd_bank),
      .rd_addr            (rd_addr),
      .rd_data            (rd_data),
      .rd_data_other      (rd_data_other),
      .rd_parity_err      (rd_dec_parity_err),
      .rd_parity_err_other(rd_dec_parity_err_other)
  );

  // Packer, CRC and DMA
  logic packer_parity_err;
  logic [AXI_ADDR_W-1:0] packer_parity_addr;

  rsc_out_packer #(
      .S        (S),
      .DEC_DEPTH(DEC_DEPTH)
  ) u_packer (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (pass_start),
      .kill               (kill),
      .compare            (pass_compare),
      .buffer             (dec_buffer),
      .k                  (cfg.k),
      .crc_len            (cfg.crc_len),
      .own_step           (der.own_step),
      .crc_cols           (job.crc_cols),
      .out_addr           (job.out_addr),
      .busy               (pass_busy),
      .done               (pass_done),
      .crc_pass           (pass_crc),
      .changed            (pass_changed),
      .bus_err            (pass_bus_err),
      .bus_resp           (pass_bus_resp),
      .bus_addr           (pass_bus_addr),
      .rd_req             (rd_req),
      .rd_both            (rd_both),
      .rd_buffer          (rd_buffer),
      .rd_bank            (rd_bank),
      .rd_addr            (rd_addr),
      .rd_data            (rd_data),
      .rd_data_other      (rd_data_other),
      .rd_parity_err      (rd_dec_parity_err),
      .rd_parity_err_other(rd_dec_parity_err_other),
      .wr_req_valid       (dma.req_valid),
      .wr_req_ready       (dma.req_ready),
      .wr_req_addr        (dma.req_addr),
      .wr_req_len         (dma.req_len),
      .wr_data_valid      (dma.data_valid),
      .wr_data_ready      (dma.data_ready),
      .wr_data            (dma.data),
      .wr_data_strb       (dma.data_strb),
      .wr_data_last       (dma.data_last),
      .wr_rsp_valid       (dma.rsp_valid),
      .wr_rsp_err         (dma.rsp_err),
      .wr_rsp_resp        (dma.rsp_resp),
      .parity_err         (packer_parity_err),
      .parity_addr        (packer_parity_addr)
  );

  // Report the first parity error of a clock
  always_comb begin
    parity_err  = in_parity_err || rd_parity_err || packer_parity_err || correct_parity_err;
    parity_mem  = MEM_DECISION;
    parity_addr = packer_parity_addr;
    if (correct_parity_err) begin
      parity_mem  = correct_parity_mem;
      parity_addr = correct_parity_addr;
    end
    if (rd_parity_err) begin
      parity_mem  = rd_parity_mem;
      parity_addr = rd_parity_addr;
    end
    if (in_parity_err) begin
      parity_mem  = in_parity_mem;
      parity_addr = in_parity_addr;
    end
  end

  // Fields the datapath does not use
  logic unused_job;
  assign unused_job = ^{job.slot, job.in_addr, job.frame, llr.rec_valid, llr.rec, llr.rd_valid,
                        cfg, der};

endmodule
