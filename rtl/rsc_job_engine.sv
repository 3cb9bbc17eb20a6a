// Job engine

module rsc_job_engine
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rsc_cfg_if.user       cfg,
    rsc_job_ctl_if.engine ctl,
    rsc_llr_rd_if.job     frames,
    rsc_axi_rd_if.client  desc_rd,
    rsc_axi_wr_if.client  cpl_wr,
    rsc_job_if.engine     dec,
    rsc_job_if.engine     enc
);

  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned DESC_BEATS = 4;
  localparam int unsigned CPL_BEATS = 2;
  localparam int unsigned DESC_BYTES_LOG2 = 5;
  localparam int unsigned CPL_BYTES_LOG2 = 4;
  localparam int unsigned WORD_ALIGN_BITS = 3;
  localparam int unsigned DESC_BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned RANK_W = 3;
  localparam logic [RANK_W-1:0] RANK_ABORTED = RANK_W'(4);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_FETCH_REQ,
    ST_FETCH_DATA,
    ST_CHECK,
    ST_DERIVE_WAIT,
    ST_FRAME_WAIT,
    ST_RUN,
    ST_FINISH,
    ST_CPL_REQ,
    ST_CPL_DATA,
    ST_CPL_RESP,
    ST_HALTED
  } state_e;

  // Position of a status in the order DESC_ERR, SYNC_LOST, BUS_ERR, PARITY, ABORTED
  function automatic logic [RANK_W-1:0] status_rank(status_e status);
    case (status)
      ST_DESC_ERR:  return RANK_W'(0);
      ST_SYNC_LOST: return RANK_W'(1);
      ST_BUS_ERR:   return RANK_W'(2);
      ST_PARITY:    return RANK_W'(3);
      ST_ABORTED:   return RANK_ABORTED;
      default:      return RANK_W'(5);
    endcase
  endfunction

  state_e                                          state;

  // Ring indices
  logic          [ RING_IDX_W-1:0]                 sq_mask;
  logic          [ RING_IDX_W-1:0]                 cq_mask;
  logic          [ RING_IDX_W-1:0]                 sq_head_q;
  logic          [ RING_IDX_W-1:0]                 cq_tail_q;
  logic          [ RING_IDX_W-1:0]                 job_index;
  logic                                            sq_pending;
  logic                                            cq_free;
  logic          [ AXI_ADDR_W-1:0]                 desc_addr_next;
  logic          [ AXI_ADDR_W-1:0]                 cpl_addr_next;
  logic          [ AXI_ADDR_W-1:0]                 desc_addr_q;
  logic          [ AXI_ADDR_W-1:0]                 cpl_addr_q;

  // Descriptor fetch
  logic          [ DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_words;
  logic          [DESC_BEAT_W-1:0]                 desc_beat;
  logic                                            fetch_err;
  axi_resp_e                                       fetch_resp;
  descriptor_t                                     desc;

  // Descriptor check
  slot_cfg_t                                       sel_cfg;
  slot_derived_t                                   sel_der;
  logic                                            op_decode;
  logic                                            op_encode;
  desc_check_e                                     check;

  // Latched job
  logic                                            job_encode;
  logic          [           31:0]                 job_tag;
  logic          [     SLOT_W-1:0]                 job_slot;
  slot_cfg_t                                       job_cfg;
  slot_derived_t                                   job_der;
  trellis_t                                        job_outer;
  trellis_t                                        job_inner;
  logic          [     ITER_W-1:0]                 job_max_iter;
  logic          [            1:0]                 job_stop_mask;
  logic          [ AXI_ADDR_W-1:0]                 job_out_addr;
  logic          [ AXI_ADDR_W-1:0]                 job_in_addr;
  frame_rec_t                                      job_frame;
  logic                                            job_sync_valid;

  // CRC matrix of the latched job
  logic                                            crc_check;
  logic                                            crc_start;
  logic                                            crc_last_step;
  logic                                            crc_done;
  logic                                            crc_ready;
  crc_cols_t                                       crc_cols;

  // Frame record at the head of the store
  logic                                            frame_loss;
  logic                                            frame_match;

  // Job outcome
  status_e                                         status_q;
  status_e                                         final_status;
  logic          [     ITER_W-1:0]                 iters_q;
  logic          [           31:0]                 corrected_q;
  logic                                            abort_pending;
  logic                                            abortable;
  logic                                            abort_hit;
  logic                                            aborted;
  logic                                            start_q;
  logic                                            stop_q;

  // Unit done, from the unit the job was sent to
  logic                                            unit_done;
  status_e                                         unit_status;
  logic          [     ITER_W-1:0]                 unit_iters;
  logic          [           31:0]                 unit_corrected;
  mem_id_e                                         unit_err_mem;
  axi_resp_e                                       unit_err_resp;
  logic          [ AXI_ADDR_W-1:0]                 unit_err_addr;

  // Completion write
  completion_t                                     cpl_entry;
  logic                                            cpl_beat;

  // Error log entry
  logic                                            err_valid_q;
  err_source_e                                     err_source_q;
  logic          [            7:0]                 err_code_q;
  logic          [ AXI_ADDR_W-1:0]                 err_addr_q;

  // Track ring occupancy
  assign sq_mask = RING_IDX_W'((32'(1) << ctl.sq_log2_size) - 32'(1));
  assign cq_mask = RING_IDX_W'((32'(1) << ctl.cq_log2_size) - 32'(1));
  assign sq_pending = ((ctl.sq_tail & sq_mask) != sq_head_q);
  assign cq_free = (((cq_tail_q + RING_IDX_W'(1)) & cq_mask) != (ctl.cq_head & cq_mask));

  // Bases are entry aligned, so no descriptor or completion crosses 4 KB
  assign desc_addr_next = {ctl.sq_base[AXI_ADDR_W-1:DESC_BYTES_LOG2], DESC_BYTES_LOG2'(0)} +
      (AXI_ADDR_W'(sq_head_q) << DESC_BYTES_LOG2);
  assign cpl_addr_next = {ctl.cq_base[AXI_ADDR_W-1:CPL_BYTES_LOG2], CPL_BYTES_LOG2'(0)} +
      (AXI_ADDR_W'(cq_tail_q) << CPL_BYTES_LOG2);

  // Reserved descriptor fields and the low ring base bits are ignored
  logic unused_bits;
  assign unused_bits = ^{
    desc.reserved0,
    desc.reserved0a,
    desc.reserved0b,
    desc.reserved3,
    ctl.sq_base[DESC_BYTES_LOG2-1:0],
    ctl.cq_base[CPL_BYTES_LOG2-1:0]
  };

  // Unpack the descriptor and select its slot
  assign desc = descriptor_t'(desc_words);
  assign cfg.sel_slot = desc.slot;
  assign sel_cfg = cfg.slot_cfg;
  assign sel_der = cfg.slot_der;
  assign op_decode = (desc.opcode == OP_DECODE);
  assign op_encode = (desc.opcode == OP_ENCODE);

  // Pick the first failing check in the error log order
  always_comb begin
    if (!op_decode && !op_encode) begin
      check = DESC_OPCODE;
    end else if (!cfg.slot_committed || !sel_der.valid) begin
      check = DESC_SLOT;
    end else if (!sel_der.s_divides_n) begin
      check = DESC_S_DIVIDES_N;
    end else if (op_decode && (desc.max_iter == '0 || 32'(desc.max_iter) > ITER_MAX)) begin
      check = DESC_MAX_ITER;
    end else if (!cfg.trellis_outer.valid) begin
      check = DESC_OUTER_TRELLIS;
    end else if (!cfg.trellis_inner.valid) begin
      check = DESC_INNER_TRELLIS;
    end else if (desc.out_addr[WORD_ALIGN_BITS-1:0] != '0 ||
                 desc.in_addr[WORD_ALIGN_BITS-1:0] != '0) begin
      check = DESC_ALIGNMENT;
    end else begin
      check = DESC_OK;
    end
  end

  // Check the head frame record
  assign frame_loss = frames.rec.loss;
  assign frame_match = (frames.rec.slot == job_slot) && (frames.rec.generation == job_der.generation);

  // Match an abort until the completion write starts
  assign abortable = (state == ST_FETCH_REQ) || (state == ST_FETCH_DATA) || (state == ST_CHECK) ||
      (state == ST_DERIVE_WAIT) || (state == ST_FRAME_WAIT) || (state == ST_RUN) ||
      (state == ST_FINISH);
  assign abort_hit = ctl.abort_req && abortable && (ctl.abort_index == job_index);
  assign aborted = abort_pending || abort_hit;

  assign final_status = (aborted && status_rank(status_q) > RANK_ABORTED) ? ST_ABORTED : status_q;

  // Select the unit that runs the job
  always_comb begin
    if (job_encode) begin
      unit_done      = enc.done;
      unit_status    = enc.done_status;
      unit_iters     = enc.done_iters;
      unit_corrected = enc.done_corrected;
      unit_err_mem   = enc.done_err_mem;
      unit_err_resp  = enc.done_err_resp;
      unit_err_addr  = enc.done_err_addr;
    end else begin
      unit_done      = dec.done;
      unit_status    = dec.done_status;
      unit_iters     = dec.done_iters;
      unit_corrected = dec.done_corrected;
      unit_err_mem   = dec.done_err_mem;
      unit_err_resp  = dec.done_err_resp;
      unit_err_addr  = dec.done_err_addr;
    end
  end

  // Step the job through fetch, check, run and completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      sq_head_q      <= '0;
      cq_tail_q      <= '0;
      job_index      <= '0;
      desc_beat      <= '0;
      fetch_err      <= 1'b0;
      fetch_resp     <= AXI_RESP_OKAY;
      job_encode     <= 1'b0;
      job_sync_valid <= 1'b0;
      status_q       <= ST_OK;
      iters_q        <= '0;
      corrected_q    <= '0;
      abort_pending  <= 1'b0;
      start_q        <= 1'b0;
      stop_q         <= 1'b0;
      cpl_beat       <= 1'b0;
      err_valid_q    <= 1'b0;
      err_source_q   <= ERR_SRC_NONE;
      err_code_q     <= '0;
    end else begin
      start_q     <= 1'b0;
      err_valid_q <= 1'b0;

      if (abort_hit) begin
        abort_pending <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          abort_pending  <= 1'b0;
          job_sync_valid <= 1'b0;
          iters_q        <= '0;
          corrected_q    <= '0;
          fetch_err      <= 1'b0;
          fetch_resp     <= AXI_RESP_OKAY;
          desc_beat      <= '0;
          if (cfg.enable && sq_pending && cq_free) begin
            job_index <= sq_head_q;
            state     <= ST_FETCH_REQ;
          end
        end

        ST_FETCH_REQ: begin
          if (desc_rd.req_ready) begin
            state <= ST_FETCH_DATA;
          end
        end

        // Drain all four beats even after an error response
        ST_FETCH_DATA: begin
          if (desc_rd.data_valid) begin
            desc_beat <= desc_beat + DESC_BEAT_W'(1);
            if (desc_rd.data_err && !fetch_err) begin
              fetch_err  <= 1'b1;
              fetch_resp <= desc_rd.data_resp;
            end
            if (desc_rd.data_last) begin
              sq_head_q <= (sq_head_q + RING_IDX_W'(1)) & sq_mask;
              if (fetch_err || desc_rd.data_err) begin
                status_q <= ST_BUS_ERR;
                err_valid_q <= 1'b1;
                err_source_q <= ERR_SRC_BUS;
                err_code_q <= {
                  2'b00, XFER_DESC_READ, 2'b00, fetch_err ? fetch_resp : desc_rd.data_resp
                };
                state <= ST_FINISH;
              end else begin
                state <= ST_CHECK;
              end
            end
          end
        end

        // Check and latch the slot in the same clock
        ST_CHECK: begin
          job_encode <= op_encode;
          if (check != DESC_OK) begin
            status_q     <= ST_DESC_ERR;
            err_valid_q  <= 1'b1;
            err_source_q <= ERR_SRC_DESC;
            err_code_q   <= check;
            state        <= ST_FINISH;
          end else if (aborted) begin
            status_q <= ST_ABORTED;
            state    <= ST_FINISH;
          end else if (op_encode) begin
            state <= ST_DERIVE_WAIT;
          end else begin
            state <= ST_FRAME_WAIT;
          end
        end

        // Dispatch an encode once its CRC matrix is complete
        ST_DERIVE_WAIT: begin
          if (aborted) begin
            status_q <= ST_ABORTED;
            state    <= ST_FINISH;
          end else if (crc_ready) begin
            start_q <= 1'b1;
            state   <= ST_RUN;
          end
        end

        // An aborted job that has not started leaves the frame for the next job, and a matching
        // frame waits for the CRC matrix
        ST_FRAME_WAIT: begin
          if (frames.rec_valid && frame_loss) begin
            status_q <= ST_SYNC_LOST;
            state    <= ST_FINISH;
          end else if (frames.rec_valid && !frame_match) begin
            status_q     <= ST_DESC_ERR;
            err_valid_q  <= 1'b1;
            err_source_q <= ERR_SRC_DESC;
            err_code_q   <= DESC_FRAME;
            state        <= ST_FINISH;
          end else if (aborted) begin
            status_q <= ST_ABORTED;
            state    <= ST_FINISH;
          end else if (frames.rec_valid && crc_ready) begin
            job_sync_valid <= 1'b1;
            start_q        <= 1'b1;
            state          <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (unit_done) begin
            stop_q      <= 1'b0;
            status_q    <= unit_status;
            iters_q     <= unit_iters;
            corrected_q <= unit_corrected;
            if (unit_status == ST_PARITY) begin
              err_valid_q  <= 1'b1;
              err_source_q <= ERR_SRC_PARITY;
              err_code_q   <= 8'(unit_err_mem);
            end else if (unit_status == ST_BUS_ERR) begin
              err_valid_q <= 1'b1;
              err_source_q <= ERR_SRC_BUS;
              err_code_q <= {
                2'b00, job_encode ? XFER_DATA_READ : XFER_DATA_WRITE, 2'b00, unit_err_resp
              };
            end
            state <= ST_FINISH;
          end else if (aborted) begin
            stop_q <= 1'b1;
          end
        end

        ST_FINISH: begin
          state <= ST_CPL_REQ;
        end

        ST_CPL_REQ: begin
          cpl_beat <= 1'b0;
          if (cpl_wr.req_ready) begin
            state <= ST_CPL_DATA;
          end
        end

        ST_CPL_DATA: begin
          if (cpl_wr.data_ready) begin
            cpl_beat <= 1'b1;
            if (cpl_beat) begin
              state <= ST_CPL_RESP;
            end
          end
        end

        // An error response halts the rings and keeps the entry for a rewrite
        ST_CPL_RESP: begin
          if (cpl_wr.rsp_valid) begin
            if (cpl_wr.rsp_err) begin
              err_valid_q  <= 1'b1;
              err_source_q <= ERR_SRC_CPL_WRITE;
              err_code_q   <= cpl_entry.status;
              state        <= ST_HALTED;
            end else begin
              cq_tail_q <= (cq_tail_q + RING_IDX_W'(1)) & cq_mask;
              state     <= ST_IDLE;
            end
          end
        end

        ST_HALTED: begin
          if (ctl.halt_clear) begin
            state <= ST_CPL_REQ;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Capture descriptor words and entry addresses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_words  <= '0;
      desc_addr_q <= '0;
      cpl_addr_q  <= '0;
    end else begin
      if (state == ST_IDLE) begin
        desc_addr_q <= desc_addr_next;
      end
      if (state == ST_FETCH_DATA && desc_rd.data_valid) begin
        desc_words[desc_beat] <= desc_rd.data;
      end
      if (state == ST_FINISH) begin
        cpl_addr_q <= cpl_addr_next;
      end
    end
  end

  // Latch the job fields at the check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_tag       <= '0;
      job_slot      <= '0;
      job_cfg       <= '0;
      job_der       <= '0;
      job_outer     <= '0;
      job_inner     <= '0;
      job_max_iter  <= '0;
      job_stop_mask <= '0;
      job_out_addr  <= '0;
      job_in_addr   <= '0;
      job_frame     <= '0;
    end else begin
      if (state == ST_IDLE) begin
        job_tag   <= '0;
        job_frame <= '0;
      end
      if (state == ST_CHECK) begin
        job_tag       <= desc.tag;
        job_slot      <= desc.slot;
        job_cfg       <= sel_cfg;
        job_der       <= sel_der;
        job_outer     <= cfg.trellis_outer;
        job_inner     <= cfg.trellis_inner;
        job_max_iter  <= ITER_W'(desc.max_iter);
        job_stop_mask <= desc.stop_mask;
        job_out_addr  <= desc.out_addr;
        job_in_addr   <= desc.in_addr;
      end
      if (state == ST_FRAME_WAIT && frames.rec_valid && !frame_loss && frame_match && !aborted &&
          crc_ready) begin
        job_frame <= frames.rec;
      end
    end
  end

  // Build the completion entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_entry <= '0;
    end else if (state == ST_FINISH) begin
      cpl_entry <= '{
          reserved1: '0,
          flywheel: job_sync_valid && job_frame.flywheel,
          inverted: job_sync_valid && job_frame.inverted,
          sync_valid: job_sync_valid,
          sync_offset: job_sync_valid ? job_frame.slip : '0,
          corrected_bits: corrected_q,
          sq_index: job_index,
          reserved0: '0,
          iters_used: iters_q,
          status: final_status,
          tag: job_tag
      };
    end
  end

  // Pick the error log address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_addr_q <= '0;
    end else if (state == ST_RUN) begin
      err_addr_q <= unit_err_addr;
    end else if (state == ST_CPL_RESP) begin
      err_addr_q <= cpl_addr_q;
    end else begin
      err_addr_q <= desc_addr_q;
    end
  end

  // Derive the CRC matrix in the eight clocks after the check of a job that passes it. The check
  // clears done, so a flag left by an earlier job never releases a dispatch.
  assign crc_check = (state == ST_CHECK);
  assign crc_start = (state == ST_CHECK) && (check == DESC_OK);
  assign crc_ready = crc_done || crc_last_step;

  rsc_crc_derive u_crc_derive (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (crc_check),
      .start    (crc_start),
      .crc_len  (job_cfg.crc_len),
      .crc_poly (job_cfg.crc_poly),
      .last_step(crc_last_step),
      .done     (crc_done),
      .cols     (crc_cols)
  );

  // Pop a loss record or a mismatched frame at once, a decoded frame when its job is done
  assign frames.rec_pop = ((state == ST_FRAME_WAIT) && frames.rec_valid && (frame_loss || !frame_match)) ||
      ((state == ST_RUN) && !job_encode && dec.done);

  // Request the descriptor read
  assign desc_rd.req_valid = (state == ST_FETCH_REQ);
  assign desc_rd.req_addr = desc_addr_q;
  assign desc_rd.req_len = 4'(DESC_BEATS - 1);
  assign desc_rd.data_ready = (state == ST_FETCH_DATA);

  // Write the completion entry in two beats
  assign cpl_wr.req_valid = (state == ST_CPL_REQ);
  assign cpl_wr.req_addr = cpl_addr_q;
  assign cpl_wr.req_len = 4'(CPL_BEATS - 1);
  assign cpl_wr.data_valid = (state == ST_CPL_DATA);
  assign cpl_wr.data = cpl_beat ? cpl_entry[2*AXI_DATA_W-1:AXI_DATA_W] : cpl_entry[AXI_DATA_W-1:0];
  assign cpl_wr.data_strb = '1;
  assign cpl_wr.data_last = cpl_beat;

  // Dispatch to one unit, both see the same latched fields
  assign dec.start = start_q && !job_encode;
  assign enc.start = start_q && job_encode;
  assign dec.stop = stop_q && !job_encode;
  assign enc.stop = stop_q && job_encode;

  assign dec.slot = job_slot;
  assign dec.slot_cfg = job_cfg;
  assign dec.slot_der = job_der;
  assign dec.crc_cols = crc_cols;
  assign dec.trellis_outer = job_outer;
  assign dec.trellis_inner = job_inner;
  assign dec.max_iter = job_max_iter;
  assign dec.stop_mask = job_stop_mask;
  assign dec.out_addr = job_out_addr;
  assign dec.in_addr = job_in_addr;
  assign dec.frame = job_frame;

  assign enc.slot = job_slot;
  assign enc.slot_cfg = job_cfg;
  assign enc.slot_der = job_der;
  assign enc.crc_cols = crc_cols;
  assign enc.trellis_outer = job_outer;
  assign enc.trellis_inner = job_inner;
  assign enc.max_iter = job_max_iter;
  assign enc.stop_mask = job_stop_mask;
  assign enc.out_addr = job_out_addr;
  assign enc.in_addr = job_in_addr;
  assign enc.frame = job_frame;

  // Report to the register file
  assign cfg.job_active = (state != ST_IDLE);
  assign ctl.sq_head = sq_head_q;
  assign ctl.cq_tail = cq_tail_q;
  assign ctl.halted = (state == ST_HALTED);
  assign ctl.cpl_event = (state == ST_CPL_RESP) && cpl_wr.rsp_valid && !cpl_wr.rsp_err;
  assign ctl.cpl_status = status_e'(cpl_entry.status);
  assign ctl.cpl_iters = cpl_entry.iters_used;
  assign ctl.cpl_okay_handshake = (state == ST_CPL_RESP) && cpl_wr.rsp_okay_handshake;
  assign ctl.err_valid = err_valid_q;
  assign ctl.err_source = err_source_q;
  assign ctl.err_code = err_code_q;
  assign ctl.err_sq_index = job_index;
  assign ctl.err_tag = job_tag;
  assign ctl.err_addr = err_addr_q;

endmodule
