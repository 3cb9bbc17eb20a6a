// Job engine checks

module rsc_job_engine_chk
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  job_active,
    input logic [           3:0] cq_log2_size,
    input logic [          15:0] cq_head,
    input logic [          15:0] cq_tail,
    input logic                  halted,
    input logic                  cpl_event,
    input logic                  cpl_okay_handshake,
    input logic                  rec_valid,
    input logic                  rec_pop,
    input logic                  desc_req_valid,
    input logic                  desc_req_ready,
    input logic [AXI_ADDR_W-1:0] desc_req_addr,
    input logic                  cpl_req_valid,
    input logic                  cpl_req_ready,
    input logic [AXI_ADDR_W-1:0] cpl_req_addr,
    input logic                  cpl_data_valid,
    input logic                  cpl_data_ready,
    input logic [AXI_DATA_W-1:0] cpl_data,
    input logic                  cpl_data_last,
    input logic                  dec_start,
    input logic                  dec_stop,
    input logic                  dec_done,
    input logic                  enc_start,
    input logic                  enc_stop,
    input logic                  enc_done,
    input logic                  crc_check,
    input logic                  crc_done
);

  logic               dec_running;
  logic               enc_running;
  int unsigned        fetches;
  int unsigned        completions;
  logic        [15:0] cq_mask;

  assign cq_mask = 16'((32'(1) << cq_log2_size) - 1);

  // Track units at work and jobs between fetch and completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_running <= 1'b0;
      enc_running <= 1'b0;
      fetches     <= 0;
      completions <= 0;
    end else begin
      if (dec_start) dec_running <= 1'b1;
      else if (dec_done) dec_running <= 1'b0;
      if (enc_start) enc_running <= 1'b1;
      else if (enc_done) enc_running <= 1'b0;
      fetches     <= fetches + 32'(desc_req_valid && desc_req_ready);
      completions <= completions + 32'(cpl_event);
    end
  end

  // One job at a time
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_start && enc_start))
  else $error("%m: decoder and encoder started together");
  assert property (@(posedge clk) disable iff (!rst_n) dec_start |-> !dec_running && !enc_running)
  else $error("%m: decoder started while a unit runs");
  assert property (@(posedge clk) disable iff (!rst_n) enc_start |-> !dec_running && !enc_running)
  else $error("%m: encoder started while a unit runs");
  assert property (@(posedge clk) disable iff (!rst_n) fetches == completions ||
                   fetches == completions + 1)
  else $error("%m: %0d descriptors fetched for %0d completions", fetches, completions);

  // A start pulse needs the whole CRC matrix of its own job, and the check clock clears the flag
  assert property (@(posedge clk) disable iff (!rst_n) dec_start || enc_start |-> crc_done)
  else $error("%m: start pulse before the CRC matrix of the job is complete");
  assert property (@(posedge clk) disable iff (!rst_n) crc_check |=> !crc_done)
  else $error("%m: CRC done flag survived the check clock");

  // Start pulses are one clock, stop only while a unit runs
  assert property (@(posedge clk) disable iff (!rst_n) dec_start |=> !dec_start)
  else $error("%m: decoder start longer than one clock");
  assert property (@(posedge clk) disable iff (!rst_n) enc_start |=> !enc_start)
  else $error("%m: encoder start longer than one clock");
  assert property (@(posedge clk) disable iff (!rst_n) dec_stop |-> dec_running)
  else $error("%m: decoder stop without a job");
  assert property (@(posedge clk) disable iff (!rst_n) enc_stop |-> enc_running)
  else $error("%m: encoder stop without a job");
  assert property (@(posedge clk) disable iff (!rst_n) dec_running || enc_running |-> job_active)
  else $error("%m: unit runs while no job is active");

  // Frame records are popped only when present
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> rec_valid)
  else $error("%m: frame record popped while none is present");

  // No fetch while halted or with the completion ring full
  assert property (@(posedge clk) disable iff (!rst_n) desc_req_valid |-> !halted)
  else $error("%m: descriptor fetch while halted");
  assert property (@(posedge clk) disable iff (!rst_n) desc_req_valid |->
      ((cq_tail + 16'(1)) & cq_mask) != (cq_head & cq_mask))
  else $error("%m: descriptor fetch with the completion ring full");
  assert property (@(posedge clk) disable iff (!rst_n) cpl_req_valid |-> !halted)
  else $error("%m: completion write while halted");

  // The interrupt's copy of a completion leads the completion event by exactly one clock
  assert property (@(posedge clk) disable iff (!rst_n) cpl_okay_handshake |=> cpl_event)
  else $error("%m: OKAY handshake of a completion write without a completion event");
  assert property (@(posedge clk) disable iff (!rst_n) cpl_event |-> $past(cpl_okay_handshake))
  else $error("%m: completion event without the OKAY handshake one clock before");

  // Client handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) desc_req_valid && !desc_req_ready |=>
      desc_req_valid && $stable(
      desc_req_addr
  ))
  else $error("%m: descriptor request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) cpl_req_valid && !cpl_req_ready |=>
      cpl_req_valid && $stable(
      cpl_req_addr
  ))
  else $error("%m: completion request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) cpl_data_valid && !cpl_data_ready |=>
      cpl_data_valid && $stable(
      cpl_data
  ) && $stable(
      cpl_data_last
  ))
  else $error("%m: completion beat dropped");

endmodule

bind rsc_job_engine rsc_job_engine_chk u_rsc_job_engine_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_active        (cfg.job_active),
    .cq_log2_size      (ctl.cq_log2_size),
    .cq_head           (ctl.cq_head),
    .cq_tail           (ctl.cq_tail),
    .halted            (ctl.halted),
    .cpl_event         (ctl.cpl_event),
    .cpl_okay_handshake(ctl.cpl_okay_handshake),
    .rec_valid         (frames.rec_valid),
    .rec_pop           (frames.rec_pop),
    .desc_req_valid    (desc_rd.req_valid),
    .desc_req_ready    (desc_rd.req_ready),
    .desc_req_addr     (desc_rd.req_addr),
    .cpl_req_valid     (cpl_wr.req_valid),
    .cpl_req_ready     (cpl_wr.req_ready),
    .cpl_req_addr      (cpl_wr.req_addr),
    .cpl_data_valid    (cpl_wr.data_valid),
    .cpl_data_ready    (cpl_wr.data_ready),
    .cpl_data          (cpl_wr.data),
    .cpl_data_last     (cpl_wr.data_last),
    .dec_start         (dec.start),
    .dec_stop          (dec.stop),
    .dec_done          (dec.done),
    .enc_start         (enc.start),
    .enc_stop          (enc.stop),
    .enc_done          (enc.done),
    .crc_check         (crc_check),
    .crc_done          (crc_done)
);
