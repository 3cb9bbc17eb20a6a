// Job engine formal harness

module rsc_job_engine_fh
  import rsc_pkg::*;
#(
    parameter int unsigned LATENCY = 2,
    parameter int unsigned TOTAL_BOUND = 43,
    localparam int unsigned FIELD_W = 32,
    localparam int unsigned BASE_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Firmware
    input logic                 enable,
    input logic [NUM_SLOTS-1:0] slot_committed,
    input logic [NUM_SLOTS-1:0] slot_valid,
    input logic [NUM_SLOTS-1:0] slot_divides,
    input logic [    GEN_W-1:0] slot_generation,
    input logic                 outer_valid,
    input logic                 inner_valid,
    input logic [   BASE_W-1:0] sq_base,
    input logic [          3:0] sq_log2_size,
    input logic [         15:0] sq_tail,
    input logic [   BASE_W-1:0] cq_base,
    input logic [          3:0] cq_log2_size,
    input logic [         15:0] cq_head,
    input logic                 abort_req,
    input logic [         15:0] abort_index,
    input logic                 halt_clear,

    // Memory behind the AXI manager
    input logic                    read_accept,
    input logic                    read_go,
    input logic      [FIELD_W-1:0] read_data,
    input axi_resp_e               read_resp,
    input logic                    write_accept,
    input logic                    write_beat,
    input logic                    write_go,
    input axi_resp_e               write_resp,
    input logic                    write_okay_handshake,

    // Frames and units
    input logic             frame_go,
    input frame_rec_t       frame_in,
    input logic             unit_go,
    input status_e          unit_status,
    input logic       [4:0] unit_iters
);

  localparam int unsigned WAIT_W = $clog2(LATENCY + 2);
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned BOUND_W = $clog2(TOTAL_BOUND + 2);

  typedef logic [WAIT_W-1:0] wait_t;

  // Hold reset in the first clock
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Program the rings once, with 2 or 4 entries each
  logic [BASE_W-1:0] sq_base_prev;
  logic [BASE_W-1:0] cq_base_prev;
  logic [3:0] sq_log2_prev;
  logic [3:0] cq_log2_prev;

  always_ff @(posedge clk) begin
    sq_base_prev <= sq_base;
    cq_base_prev <= cq_base;
    sq_log2_prev <= sq_log2_size;
    cq_log2_prev <= cq_log2_size;
  end

  always_comb begin
    assume (sq_log2_size >= 4'd1 && sq_log2_size <= 4'd2);
    assume (cq_log2_size >= 4'd1 && cq_log2_size <= 4'd2);
    assume (32'(sq_tail) < (32'(1) << sq_log2_size));
    assume (32'(cq_head) < (32'(1) << cq_log2_size));
    if (started) begin
      assume (sq_base == sq_base_prev && cq_base == cq_base_prev);
      assume (sq_log2_size == sq_log2_prev && cq_log2_size == cq_log2_prev);
    end
  end

  // Connect the register file side, selecting the slot the engine names
  rsc_cfg_if cfg ();
  rsc_job_ctl_if ctl ();

  always_comb begin
    cfg.enable = enable;
    cfg.slot_committed = slot_committed[cfg.sel_slot];
    cfg.slot_cfg = '0;
    cfg.slot_der = '0;
    cfg.slot_der.valid = slot_valid[cfg.sel_slot];
    cfg.slot_der.s_divides_n = slot_divides[cfg.sel_slot];
    cfg.slot_der.generation = slot_generation;
    cfg.trellis_outer = '0;
    cfg.trellis_outer.valid = outer_valid;
    cfg.trellis_inner = '0;
    cfg.trellis_inner.valid = inner_valid;
  end

  assign ctl.sq_base = AXI_ADDR_W'(sq_base);
  assign ctl.sq_log2_size = sq_log2_size;
  assign ctl.sq_tail = sq_tail;
  assign ctl.cq_base = AXI_ADDR_W'(cq_base);
  assign ctl.cq_log2_size = cq_log2_size;
  assign ctl.cq_head = cq_head;
  assign ctl.abort_req = abort_req;
  assign ctl.abort_index = abort_index;
  assign ctl.halt_clear = halt_clear;

  // Engine under test
  rsc_llr_rd_if #(.S(S_SMALL)) frames ();
  rsc_axi_rd_if desc_rd ();
  rsc_axi_wr_if cpl_wr ();
  rsc_job_if dec ();
  rsc_job_if enc ();

  rsc_job_engine u_job_engine (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .ctl    (ctl),
      .frames (frames),
      .desc_rd(desc_rd),
      .cpl_wr (cpl_wr),
      .dec    (dec),
      .enc    (enc)
  );

  // Answer only OKAY or SLVERR
  always_comb begin
    assume (read_resp == AXI_RESP_OKAY || read_resp == AXI_RESP_SLVERR);
    assume (write_resp == AXI_RESP_OKAY || write_resp == AXI_RESP_SLVERR);
  end

  // Take requests and write beats within LATENCY cycles
  wait_t read_req_wait;
  wait_t write_req_wait;
  wait_t write_beat_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_req_wait   <= '0;
      write_req_wait  <= '0;
      write_beat_wait <= '0;
    end else begin
      read_req_wait   <= (desc_rd.req_valid && !desc_rd.req_ready) ? read_req_wait + 1'b1 : '0;
      write_req_wait  <= (cpl_wr.req_valid && !cpl_wr.req_ready) ? write_req_wait + 1'b1 : '0;
      write_beat_wait <= (cpl_wr.data_valid && !cpl_wr.data_ready) ? write_beat_wait + 1'b1 : '0;
    end
  end

  assign desc_rd.req_ready = read_accept || read_req_wait >= wait_t'(LATENCY);
  assign cpl_wr.req_ready  = write_accept || write_req_wait >= wait_t'(LATENCY);
  assign cpl_wr.data_ready = write_beat || write_beat_wait >= wait_t'(LATENCY);

  // Return read beats, each within LATENCY cycles of the one before
  logic read_busy;
  logic [BEAT_W-1:0] read_left;
  wait_t read_wait;

  assign desc_rd.data_valid = read_busy && (read_go || read_wait >= wait_t'(LATENCY));
  assign desc_rd.data = AXI_DATA_W'(read_data);
  assign desc_rd.data_last = read_left == '0;
  assign desc_rd.data_err = read_resp != AXI_RESP_OKAY;
  assign desc_rd.data_resp = read_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
      read_left <= '0;
      read_wait <= '0;
    end else begin
      read_wait <= (read_busy && !desc_rd.data_valid) ? read_wait + 1'b1 : '0;
      if (desc_rd.req_valid && desc_rd.req_ready) begin
        read_busy <= 1'b1;
        read_left <= desc_rd.req_len;
      end else if (desc_rd.data_valid && desc_rd.data_ready) begin
        read_left <= read_left - 1'b1;
        if (desc_rd.data_last) read_busy <= 1'b0;
      end
    end
  end

  // Respond to a write one to LATENCY + 1 cycles after its last beat
  logic  response_due;
  wait_t response_wait;

  assign cpl_wr.rsp_valid = response_due && (write_go || response_wait >= wait_t'(LATENCY));
  assign cpl_wr.rsp_err   = write_resp != AXI_RESP_OKAY;
  assign cpl_wr.rsp_resp  = write_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_due  <= 1'b0;
      response_wait <= '0;
    end else begin
      response_wait <= (response_due && !cpl_wr.rsp_valid) ? response_wait + 1'b1 : '0;
      if (cpl_wr.data_valid && cpl_wr.data_ready && cpl_wr.data_last) begin
        response_due <= 1'b1;
      end else if (cpl_wr.rsp_valid) begin
        response_due <= 1'b0;
      end
    end
  end

  // Announce an OKAY response one clock ahead of it, as the AXI manager does
  logic write_okay_handshake_q;

  assign cpl_wr.rsp_okay_handshake = write_okay_handshake;

  always_ff @(posedge clk) begin
    write_okay_handshake_q <= rst_n && write_okay_handshake;
  end

  always_comb begin
    if (rst_n) assume (write_okay_handshake_q == (cpl_wr.rsp_valid && !cpl_wr.rsp_err));
  end

  // Present a frame record within LATENCY cycles of the last one leaving
  logic rec_present;
  frame_rec_t rec_q;
  wait_t rec_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_present <= 1'b0;
      rec_q       <= '0;
      rec_wait    <= '0;
    end else begin
      rec_wait <= rec_present ? '0 : rec_wait + 1'b1;
      if (rec_present && frames.rec_pop) begin
        rec_present <= 1'b0;
      end else if (!rec_present && (frame_go || rec_wait >= wait_t'(LATENCY))) begin
        rec_present <= 1'b1;
        rec_q       <= frame_in;
      end
    end
  end

  assign frames.rec_valid = rec_present;
  assign frames.rec = rec_q;
  assign frames.rd_valid = 1'b0;
  assign frames.rd_llr = '0;
  assign frames.rd_parity_err = 1'b0;
  assign frames.rd_err_bank = '0;

  // Finish a decoder or encoder job within LATENCY cycles of its start
  logic  unit_busy;
  logic  unit_encode;
  wait_t unit_wait;
  logic  unit_done;

  assign unit_done = unit_busy && (unit_go || unit_wait >= wait_t'(LATENCY));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_busy   <= 1'b0;
      unit_encode <= 1'b0;
      unit_wait   <= '0;
    end else begin
      unit_wait <= (unit_busy && !unit_done) ? unit_wait + 1'b1 : '0;
      if (dec.start || enc.start) begin
        unit_busy   <= 1'b1;
        unit_encode <= enc.start;
      end else if (unit_done) begin
        unit_busy <= 1'b0;
      end
    end
  end

  always_comb begin
    assume (32'(unit_status) < NUM_STATUS);
  end

  assign dec.done = unit_done && !unit_encode;
  assign enc.done = unit_done && unit_encode;
  assign dec.done_status = unit_status;
  assign enc.done_status = unit_status;
  assign dec.done_iters = unit_iters;
  assign enc.done_iters = unit_iters;
  assign dec.done_corrected = '0;
  assign enc.done_corrected = '0;
  assign dec.done_err_mem = MEM_FRAME;
  assign enc.done_err_mem = MEM_FRAME;
  assign dec.done_err_resp = AXI_RESP_SLVERR;
  assign enc.done_err_resp = AXI_RESP_SLVERR;
  assign dec.done_err_addr = '0;
  assign enc.done_err_addr = '0;

  // Check that the memory model sees one request at a time
  f_single_read :
  assert property (@(posedge clk) !rst_n || !(desc_rd.req_valid && read_busy));

  f_single_write :
  assert property (@(posedge clk) !rst_n || !(cpl_wr.req_valid && response_due));

  // Count from a posted descriptor at an idle engine, or from a halt clear, to the completion or the halt
  logic [15:0] sq_mask;
  logic [15:0] cq_mask;
  logic posted;
  logic released;
  logic pending;
  logic [BOUND_W-1:0] elapsed;

  assign sq_mask = 16'((32'(1) << sq_log2_size) - 32'(1));
  assign cq_mask = 16'((32'(1) << cq_log2_size) - 32'(1));
  assign posted = enable && !cfg.job_active && ((sq_tail & sq_mask) != ctl.sq_head) &&
      (((ctl.cq_tail + 16'(1)) & cq_mask) != (cq_head & cq_mask));
  assign released = ctl.halted && halt_clear;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.cpl_event || (ctl.halted && !halt_clear)) begin
      pending <= 1'b0;
      elapsed <= '0;
    end else if (released) begin
      pending <= 1'b1;
      elapsed <= BOUND_W'(1);
    end else if (pending || posted) begin
      pending <= 1'b1;
      elapsed <= elapsed + 1'b1;
    end
  end

  f_completion_bound :
  assert property (@(posedge clk) !rst_n || elapsed <= BOUND_W'(TOTAL_BOUND));

endmodule
