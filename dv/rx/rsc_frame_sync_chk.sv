// Frame synchronizer checker

module rsc_frame_sync_chk
  import rsc_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         step,
    input logic                                         busy,
    input logic                                         event_valid,
    input logic                                         pending,
    input logic                                         pending_next,
    input logic        [ SYNC_LEAD_W-1:0]               lead,
    input logic        [ SYNC_LEAD_W-1:0]               lead_next,
    input logic                                         reached,
    input logic                                         writer_idle,
    input logic                                         writer_open,
    input logic        [         N_W-1:0]               count,
    input logic        [         N_W-1:0]               capture_n,
    input logic        [NUM_CHANNELS-1:0][DESKEW_W-1:0] delay,
    input logic                                         ready,
    input logic                                         wr_en,
    input logic                                         wr_first,
    input logic        [         W_W-1:0]               wr_w,
    input logic                                         rec_push,
    // Slips belong to the marker that closes a frame and are left to the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input sync_event_t                                  event_in,
    input frame_rec_t                                   rec
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Check every decided event against the writer's queue and its records
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned RECORD_INDEX_W = $clog2(RECORD_DEPTH);
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);

  logic [EVENT_COUNT_W-1:0] outstanding;
  logic [EVENT_COUNT_W-1:0] outstanding_next;
  logic [EVENT_DEPTH-1:0][SYNC_LEAD_W-1:0] steps_left;
  logic [EVENT_DEPTH-1:0][SYNC_LEAD_W-1:0] steps_next;
  logic due;

  sync_event_t decisions[RECORD_DEPTH];
  logic [RECORD_INDEX_W-1:0] head_index;
  logic [RECORD_INDEX_W-1:0] tail_index;
  logic [RECORD_COUNT_W-1:0] records;
  sync_event_t head;
  logic recorded;
  int unsigned written;

  // Count each decided event down to the first symbol of its marker
  always_comb begin
    due = step && (outstanding != '0) && (steps_left[0] == '0);
    outstanding_next = outstanding - EVENT_COUNT_W'(due);
    for (int i = 0; i < EVENT_DEPTH; i++) begin
      steps_next[i] = step ? steps_left[i] - SYNC_LEAD_W'(1) : steps_left[i];
    end
    if (due) begin
      for (int i = 0; i < EVENT_DEPTH - 1; i++) begin
        steps_next[i] = steps_left[i+1] - SYNC_LEAD_W'(1);
      end
      steps_next[EVENT_DEPTH-1] = '0;
    end
    if (event_valid && (outstanding_next < EVENT_COUNT_W'(EVENT_DEPTH))) begin
      steps_next[outstanding_next[EVENT_COUNT_W-2:0]] = event_in.lead;
      outstanding_next = outstanding_next + EVENT_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      steps_left  <= '0;
    end else begin
      outstanding <= outstanding_next;
      steps_left  <= steps_next;
    end
  end

  // Queue every capture and loss in decision order
  assign recorded = event_valid && (event_in.capture || event_in.loss);
  assign head = decisions[head_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_index <= '0;
      tail_index <= '0;
      records <= '0;
    end else begin
      if (recorded) begin
        decisions[tail_index] <= event_in;
        tail_index <= tail_index + RECORD_INDEX_W'(1);
      end
      if (rec_push) begin
        head_index <= head_index + RECORD_INDEX_W'(1);
      end
      records <= records + RECORD_COUNT_W'(recorded) - RECORD_COUNT_W'(rec_push);
    end
  end

  // Count the symbols of the open frame, padding included
  always_ff @(posedge clk) begin
    if (!rst_n || (rec_push && !rec.loss)) begin
      written <= 0;
    end else if (wr_en) begin
      written <= wr_first ? 1 : written + 1;
    end
  end

  // Every decided event is held until its marker is reached, and never more than two
  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(outstanding) == 32'(pending) + 32'(pending_next))
  else
    $error(
        "%0d boundary events decided and not reached, the writer holds %0d",
        outstanding,
        32'(pending) + 32'(pending_next)
    );

  a_event_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= EVENT_COUNT_W'(2))
  else $error("%0d boundary events decided and not reached", outstanding);

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    recorded |-> (records < RECORD_COUNT_W'(RECORD_DEPTH)) || rec_push)
  else $error("more than %0d decided events without their records", RECORD_DEPTH);

  // Records come in decision order, a loss record between the frames decided around its loss
  a_record_decided :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> records != '0)
  else $error("record pushed with no capture or loss decided for it");

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec.loss == head.loss)
  else
    $error("record loss %0d pushed where the next decided event has loss %0d", rec.loss, head.loss);

  // A frame record carries the fields of the capture that started the frame
  a_record_inverted :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_push && !rec.loss |-> rec.inverted == head.inverted)
  else
    $error(
        "frame record inverted %0d, its capture decided inverted %0d", rec.inverted, head.inverted
    );

  a_record_flywheel :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_push && !rec.loss |-> rec.flywheel == head.flywheel)
  else
    $error(
        "frame record flywheel %0d, its capture decided flywheel %0d", rec.flywheel, head.flywheel
    );

  a_record_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_push && !rec.loss |-> rec.slot == head.slot)
  else $error("frame record slot %0d, its capture decided slot %0d", rec.slot, head.slot);

  a_record_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_push && !rec.loss |-> rec.generation == head.generation)
  else
    $error(
        "frame record generation %0d, its capture decided generation %0d",
        rec.generation,
        head.generation
    );

  // A frame holds exactly the N of its own capture, and its buffer takes that capture's W
  a_record_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_push && !rec.loss |-> written == 32'(head.n))
  else $error("frame record after %0d symbols, its capture decided N %0d", written, head.n);

  a_frame_width :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_first && (records != '0) && !head.loss |-> wr_w == head.w)
  else $error("frame opened with W %0d, its capture decided W %0d", wr_w, head.w);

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
    .event_in    (event_out),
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
    .ready       (frame.ready),
    .wr_en       (frame.wr_en),
    .wr_first    (frame.wr_first),
    .wr_w        (frame.wr_w),
    .rec_push    (frame.rec_push),
    .rec         (frame.rec)
);
