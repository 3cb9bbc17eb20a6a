// Job engine ordering and progress checks

module rsc_job_engine_fchk
  import rsc_pkg::*;
#(
    parameter int unsigned OWN_BOUND = 23
) (
    input logic clk,
    input logic rst_n,

    // Ring registers
    input logic                  enable,
    input logic [AXI_ADDR_W-1:0] sq_base,
    input logic [           3:0] sq_log2_size,
    input logic [          15:0] sq_tail,
    input logic [          15:0] sq_head,
    input logic [AXI_ADDR_W-1:0] cq_base,
    input logic [           3:0] cq_log2_size,
    input logic [          15:0] cq_head,
    input logic [          15:0] cq_tail,
    input logic                  halted,
    input logic                  halt_clear,
    input logic                  cpl_event,
    input logic                  job_active,

    // Descriptor fetch
    input logic                  desc_req_valid,
    input logic                  desc_req_ready,
    input logic [AXI_ADDR_W-1:0] desc_req_addr,
    input logic                  desc_data_valid,
    input logic                  desc_data_ready,
    input logic                  desc_data_last,
    input logic                  desc_data_err,

    // Completion write
    input logic                  cpl_req_valid,
    input logic                  cpl_req_ready,
    input logic [AXI_ADDR_W-1:0] cpl_req_addr,
    input logic                  cpl_data_valid,
    input logic                  cpl_data_ready,
    input logic [AXI_DATA_W-1:0] cpl_data,
    input logic                  cpl_data_last,
    input logic                  cpl_rsp_valid,
    input logic                  cpl_rsp_err,

    // Units and frames
    input logic dec_start,
    input logic dec_done,
    input logic enc_start,
    input logic enc_done,
    input logic frame_wait,

    // CRC derivation
    input logic crc_done
);

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned DESC_SHIFT = 5;
  localparam int unsigned CPL_SHIFT = 4;
  localparam int unsigned SQ_INDEX_LSB = 48;
  localparam int unsigned OWN_W = $clog2(OWN_BOUND + 2);
  localparam int unsigned DERIVE_CLOCKS = 8;
  localparam int unsigned DERIVE_W = $clog2(DERIVE_CLOCKS + 1);

  typedef logic [INDEX_W-1:0] index_t;

  // Ring geometry
  index_t sq_mask;
  index_t cq_mask;
  logic [AXI_ADDR_W-1:0] sq_origin;
  logic [AXI_ADDR_W-1:0] cq_origin;
  logic work_posted;

  assign sq_mask   = index_t'((32'(1) << sq_log2_size) - 32'(1));
  assign cq_mask   = index_t'((32'(1) << cq_log2_size) - 32'(1));
  assign sq_origin = {sq_base[AXI_ADDR_W-1:DESC_SHIFT], DESC_SHIFT'(0)};
  assign cq_origin = {cq_base[AXI_ADDR_W-1:CPL_SHIFT], CPL_SHIFT'(0)};

  // Bases are entry aligned, the low bits are ignored as in the engine
  logic unused_base;
  assign unused_base = ^{sq_base[DESC_SHIFT-1:0], cq_base[CPL_SHIFT-1:0]};

  assign work_posted = enable && !halted && ((sq_tail & sq_mask) != sq_head) &&
      (((cq_tail + index_t'(1)) & cq_mask) != (cq_head & cq_mask));

  // Handshakes
  logic fetch_take;
  logic fetch_end;
  logic cpl_take;
  logic beat_take;
  logic cpl_ok;

  assign fetch_take = desc_req_valid && desc_req_ready;
  assign fetch_end = desc_data_valid && desc_data_ready && desc_data_last;
  assign cpl_take = cpl_req_valid && cpl_req_ready;
  assign beat_take = cpl_data_valid && cpl_data_ready;
  assign cpl_ok = cpl_rsp_valid && !cpl_rsp_err;

  // Track jobs, ring positions and the entry of the last attempt
  logic [1:0] jobs_open;
  index_t next_fetch;
  index_t next_entry;
  index_t job_sq_index;
  logic rewrite_due;
  logic clear_seen;
  logic beat_second;
  logic [1:0][AXI_DATA_W-1:0] entry_words;
  logic response_due;
  logic unit_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_open    <= '0;
      next_fetch   <= '0;
      next_entry   <= '0;
      job_sq_index <= '0;
      rewrite_due  <= 1'b0;
      clear_seen   <= 1'b0;
      beat_second  <= 1'b0;
      entry_words  <= '0;
      response_due <= 1'b0;
      unit_running <= 1'b0;
    end else begin
      if (fetch_take) begin
        job_sq_index <= index_t'((desc_req_addr - sq_origin) >> DESC_SHIFT);
      end
      if (fetch_end) begin
        next_fetch <= (next_fetch + index_t'(1)) & sq_mask;
      end
      jobs_open <= jobs_open + 2'(fetch_take) - 2'(cpl_ok);

      if (cpl_take) begin
        beat_second <= 1'b0;
        clear_seen  <= 1'b0;
      end
      if (beat_take) begin
        beat_second <= !cpl_data_last;
        if (!rewrite_due) entry_words[beat_second] <= cpl_data;
        if (cpl_data_last) response_due <= 1'b1;
      end
      if (cpl_rsp_valid) begin
        response_due <= 1'b0;
        rewrite_due  <= cpl_rsp_err;
      end
      if (cpl_ok) begin
        next_entry <= (next_entry + index_t'(1)) & cq_mask;
      end
      if (halted && halt_clear) begin
        clear_seen <= 1'b1;
      end

      if (dec_start || enc_start) begin
        unit_running <= 1'b1;
      end else if (dec_done || enc_done) begin
        unit_running <= 1'b0;
      end
    end
  end

  // Count the engine's own cycles of a job, leaving out every wait on another party
  logic waiting;
  logic [OWN_W-1:0] own_cycles;

  assign waiting = !(job_active || work_posted) || halted || frame_wait ||
      (desc_req_valid && !desc_req_ready) || (desc_data_ready && !desc_data_valid) ||
      (cpl_req_valid && !cpl_req_ready) || (cpl_data_valid && !cpl_data_ready) ||
      (response_due && !cpl_rsp_valid) || (unit_running && !dec_done && !enc_done);

  always_ff @(posedge clk) begin
    if (!rst_n || cpl_event || halted) begin
      own_cycles <= '0;
    end else if (!waiting && own_cycles != '1) begin
      own_cycles <= own_cycles + OWN_W'(1);
    end
  end

  // Count the clocks since the check clock, the clock after the last beat of a fetch without an
  // error response
  logic fetch_bad;
  logic check_clock;
  logic after_check;
  logic [DERIVE_W-1:0] derive_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_bad     <= 1'b0;
      check_clock   <= 1'b0;
      after_check   <= 1'b0;
      derive_clocks <= '0;
    end else begin
      if (fetch_take) fetch_bad <= 1'b0;
      else if (desc_data_valid && desc_data_ready && desc_data_err) fetch_bad <= 1'b1;
      check_clock <= fetch_end && !fetch_bad && !desc_data_err;
      after_check <= check_clock;
      if (check_clock) begin
        derive_clocks <= '0;
      end else if (derive_clocks != DERIVE_W'(DERIVE_CLOCKS)) begin
        derive_clocks <= derive_clocks + DERIVE_W'(1);
      end
    end
  end

  // Check values
  logic fetch_in_order;
  logic entry_in_order;
  logic entry_kept;
  logic index_echoed;

  assign fetch_in_order = (desc_req_addr == sq_origin + (AXI_ADDR_W'(next_fetch) << DESC_SHIFT));
  assign entry_in_order = (cpl_req_addr == cq_origin + (AXI_ADDR_W'(next_entry) << CPL_SHIFT));
  assign entry_kept = (cpl_data == entry_words[beat_second]);
  assign index_echoed = (cpl_data[SQ_INDEX_LSB+:INDEX_W] == job_sq_index);

`ifdef FORMAL
  f_fetch_after_completion :
  assert property (@(posedge clk) !rst_n || !fetch_take || jobs_open == '0);

  f_fetch_in_order :
  assert property (@(posedge clk) !rst_n || !fetch_take || fetch_in_order);

  f_one_completion_per_job :
  assert property (@(posedge clk) !rst_n || !cpl_take || jobs_open == 2'd1);

  f_entry_in_order :
  assert property (@(posedge clk) !rst_n || !cpl_take || entry_in_order);

  f_rewrite_after_clear :
  assert property (@(posedge clk) !rst_n || !cpl_take || !rewrite_due || clear_seen);

  f_rewrite_same_entry :
  assert property (@(posedge clk) !rst_n || !beat_take || !rewrite_due || entry_kept);

  f_index_echoed :
  assert property (@(posedge clk) !rst_n || !beat_take || beat_second || index_echoed);

  f_own_cycles :
  assert property (@(posedge clk) !rst_n || own_cycles <= OWN_W'(OWN_BOUND));

  f_start_after_derivation :
  assert property (@(posedge clk) !rst_n || !(dec_start || enc_start) ||
                   (crc_done && derive_clocks == DERIVE_W'(DERIVE_CLOCKS)));

  f_done_cleared_at_check :
  assert property (@(posedge clk) !rst_n || !after_check || !crc_done);
`else
  a_fetch_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> jobs_open == '0)
  else $error("descriptor fetched with %0d jobs open", jobs_open);

  a_fetch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> fetch_in_order)
  else $error("descriptor fetch at 0x%0h, expected entry %0d", desc_req_addr, next_fetch);

  a_one_completion_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take |-> jobs_open == 2'd1)
  else $error("completion write with %0d jobs open", jobs_open);

  a_entry_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take |-> entry_in_order)
  else $error("completion write at 0x%0h, expected entry %0d", cpl_req_addr, next_entry);

  a_rewrite_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take && rewrite_due |-> clear_seen)
  else $error("completion rewritten without HALT_CLEAR");

  a_rewrite_same_entry :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take && rewrite_due |-> entry_kept)
  else $error("rewritten completion differs from the first attempt");

  a_index_echoed :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take && !beat_second |-> index_echoed)
  else
    $error(
        "completion carries sq_index %0d, job was %0d",
        cpl_data[SQ_INDEX_LSB+:INDEX_W],
        job_sq_index
    );

  a_own_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) own_cycles <= OWN_W'(OWN_BOUND))
  else $error("job engine spent more than %0d cycles of its own on a job", OWN_BOUND);

  a_start_after_derivation :
  assert property (@(posedge clk) disable iff (!rst_n) dec_start || enc_start |->
      crc_done && derive_clocks == DERIVE_W'(DERIVE_CLOCKS))
  else $error("start %0d clocks after the check clock, CRC done %0d", derive_clocks, crc_done);

  a_done_cleared_at_check :
  assert property (@(posedge clk) disable iff (!rst_n) after_check |-> !crc_done)
  else $error("CRC done flag still set in the clock after the check");
`endif

endmodule

bind rsc_job_engine rsc_job_engine_fchk u_job_engine_fchk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (cfg.enable),
    .sq_base        (ctl.sq_base),
    .sq_log2_size   (ctl.sq_log2_size),
    .sq_tail        (ctl.sq_tail),
    .sq_head        (ctl.sq_head),
    .cq_base        (ctl.cq_base),
    .cq_log2_size   (ctl.cq_log2_size),
    .cq_head        (ctl.cq_head),
    .cq_tail        (ctl.cq_tail),
    .halted         (ctl.halted),
    .halt_clear     (ctl.halt_clear),
    .cpl_event      (ctl.cpl_event),
    .job_active     (cfg.job_active),
    .desc_req_valid (desc_rd.req_valid),
    .desc_req_ready (desc_rd.req_ready),
    .desc_req_addr  (desc_rd.req_addr),
    .desc_data_valid(desc_rd.data_valid),
    .desc_data_ready(desc_rd.data_ready),
    .desc_data_last (desc_rd.data_last),
    .desc_data_err  (desc_rd.data_err),
    .cpl_req_valid  (cpl_wr.req_valid),
    .cpl_req_ready  (cpl_wr.req_ready),
    .cpl_req_addr   (cpl_wr.req_addr),
    .cpl_data_valid (cpl_wr.data_valid),
    .cpl_data_ready (cpl_wr.data_ready),
    .cpl_data       (cpl_wr.data),
    .cpl_data_last  (cpl_wr.data_last),
    .cpl_rsp_valid  (cpl_wr.rsp_valid),
    .cpl_rsp_err    (cpl_wr.rsp_err),
    .dec_start      (dec.start),
    .dec_done       (dec.done),
    .enc_start      (enc.start),
    .enc_done       (enc.done),
    .frame_wait     (state == ST_FRAME_WAIT && !frames.rec_valid),
    .crc_done       (crc_done)
);
