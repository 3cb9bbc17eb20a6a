// Decoder cover points

module rsc_decoder_cov
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8
) (
    input logic clk,
    input logic rst_n,

    input logic          start,
    input slot_cfg_t     slot_cfg,
    input slot_derived_t slot_der,
    input logic          done,
    input status_e       done_status,
    input mem_id_e       done_err_mem
);

  localparam int unsigned WARM_UP = 32;

  logic [4:0] period;
  logic [4:0] kept;
  logic       tail_in_warm_up;

  // Kept bits per puncture period
  always_comb begin
    period = (slot_cfg.punct_period == '0) ? 5'd1 : 5'(slot_cfg.punct_period);
    kept   = '0;
    for (int b = 0; b < 2 * PUNCT_P_MAX; b++) begin
      if (b < 2 * int'(period)) kept += 5'(slot_cfg.punct_mask[b]);
    end
  end

  // Find an outer tail bit read in the last inner segment's warm-up
  function automatic logic tail_reaches_warm_up(slot_cfg_t cfg, slot_derived_t der, int unsigned p);
    longint unsigned n = longint'(der.n);
    longint unsigned w = longint'(der.w);
    longint unsigned f1 = longint'(cfg.qpp_f1);
    longint unsigned f2 = longint'(cfg.qpp_f2);
    longint unsigned tail = 0;
    longint unsigned first;
    longint unsigned lowest;
    if (n == 0 || S < 2 || w == 0) return 1'b0;
    for (int unsigned s = 0; s < TAIL_STEPS; s++) begin
      int unsigned step = (int'(cfg.k) + s) % p;
      tail += longint'(cfg.punct_mask[2*step]) + longint'(cfg.punct_mask[2*step+1]);
    end
    first  = (longint'(S) - 1) * w;
    lowest = (first > longint'(WARM_UP)) ? first - longint'(WARM_UP) : 0;
    for (longint unsigned i = lowest; i < first; i++) begin
      if ((f1 * i + ((f2 * i) % n) * i) % n >= n - tail) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb tail_in_warm_up = start && tail_reaches_warm_up(slot_cfg, slot_der, int'(period));

  // Every rate
  c_rate_1_2 :
  cover property (@(posedge clk) disable iff (!rst_n) start && 32'(kept) == 2 * 32'(period));
  c_rate_2_3 :
  cover property (@(posedge clk) disable iff (!rst_n) start && 2 * 32'(kept) == 3 * 32'(period));
  c_rate_3_4 :
  cover property (@(posedge clk) disable iff (!rst_n) start && 3 * 32'(kept) == 4 * 32'(period));
  c_rate_4_5 :
  cover property (@(posedge clk) disable iff (!rst_n) start && 4 * 32'(kept) == 5 * 32'(period));

  // Every CRC length
  c_crc_none :
  cover property (@(posedge clk) disable iff (!rst_n) start && slot_cfg.crc_len == CRC_NONE);
  c_crc_16 :
  cover property (@(posedge clk) disable iff (!rst_n) start && slot_cfg.crc_len == CRC_16);
  c_crc_24 :
  cover property (@(posedge clk) disable iff (!rst_n) start && slot_cfg.crc_len == CRC_24);
  c_crc_32 :
  cover property (@(posedge clk) disable iff (!rst_n) start && slot_cfg.crc_len == CRC_32);

  // Algorithm switched between two decode jobs, either way
  logic job_seen;
  logic last_map;
  logic start_map;

  assign start_map = slot_cfg.algorithm == ALG_MAX_LOG_MAP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_seen <= 1'b0;
    end else if (start) begin
      job_seen <= 1'b1;
      last_map <= start_map;
    end
  end

  c_alg_to_map :
  cover property (@(posedge clk) disable iff (!rst_n) start && job_seen && !last_map && start_map);
  c_alg_to_sova :
  cover property (@(posedge clk) disable iff (!rst_n) start && job_seen && last_map && !start_map);

  // Tail bits in the last segment's warm-up
  c_tail_in_warm_up :
  cover property (@(posedge clk) disable iff (!rst_n) tail_in_warm_up);

  // Parity error in every decoder memory
  c_parity_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && done_status == ST_PARITY && done_err_mem == MEM_FRAME);
  c_parity_e_o2i :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && done_status == ST_PARITY && done_err_mem == MEM_EXT_O2I);
  c_parity_e_i2o :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && done_status == ST_PARITY && done_err_mem == MEM_EXT_I2O);
  c_parity_decision :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && done_status == ST_PARITY && done_err_mem == MEM_DECISION);

endmodule

bind rsc_decoder rsc_decoder_cov #(
    .S(S)
) u_rsc_decoder_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (job.start),
    .slot_cfg    (job.slot_cfg),
    .slot_der    (job.slot_der),
    .done        (job.done),
    .done_status (job.done_status),
    .done_err_mem(job.done_err_mem)
);
