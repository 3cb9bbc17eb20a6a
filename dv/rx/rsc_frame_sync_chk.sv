// Frame synchronizer checker

module rsc_frame_sync_chk
  import rsc_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  step,
    input logic                                  busy,
    input logic                                  event_valid,
    input logic                                  pending,
    input logic                                  pending_next,
    input logic [ SYNC_LEAD_W-1:0]               lead,
    input logic [ SYNC_LEAD_W-1:0]               lead_next,
    input logic                                  reached,
    input logic                                  writer_idle,
    input logic                                  writer_open,
    input logic [         N_W-1:0]               count,
    input logic [         N_W-1:0]               capture_n,
    input logic [NUM_CHANNELS-1:0][DESKEW_W-1:0] delay,
    input logic                                  ready
);

  // The boundary event queue holds two events and never overflows
  a_event_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid && pending && pending_next |-> reached);

  // Events reach the writer in the order they were decided
  a_event_order :
  assert property (@(posedge clk) disable iff (!rst_n) pending_next |-> pending && (lead_next > lead));

  // An event is reached only between frames or while one is written
  a_event_state :
  assert property (@(posedge clk) disable iff (!rst_n) reached |-> writer_idle || writer_open);

  // A frame never takes more than N symbols
  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n) count <= capture_n || writer_idle);

  // Nothing advances while padding or queueing a record, or while the store is full
  a_step_ready :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !busy && ready);

  // Channel delays stay inside the deskew range
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    a_delay_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      delay[c] >= DESKEW_W'(DESKEW_MIN) && delay[c] <= DESKEW_W'(DESKEW_MAX));
  end

endmodule

bind rsc_frame_sync rsc_frame_sync_chk u_frame_sync_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .step        (step),
    .busy        (busy),
    .event_valid (event_valid),
    .pending     (u_writer.pending),
    .pending_next(u_writer.pending_next),
    .lead        (u_writer.held.lead),
    .lead_next   (u_writer.held_next.lead),
    .reached     (u_writer.reached),
    .writer_idle (u_writer.state == u_writer.WR_IDLE),
    .writer_open ((u_writer.state == u_writer.WR_DATA) || (u_writer.state == u_writer.WR_FULL)),
    .count       (u_writer.count),
    .capture_n   (u_writer.capture_n),
    .delay       (delay),
    .ready       (frame.ready)
);
