// Max-log-MAP engine checker

module rsc_map_engine_chk
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input siso_mode_e mode,
    input logic in_valid,
    input logic in_first,
    input logic in_known_start,
    input logic in_last,
    input logic in_end,
    input logic [SISO_TAG_W-1:0] in_tag,
    input llr_t in_llr_a,
    input llr_t in_llr_b,
    input logic kill,
    input logic busy,
    input logic out_valid,
    input logic [SISO_TAG_W-1:0] out_tag,
    input logic [MAP_COUNT_W-MAP_OFFSET_W-1:0] period,
    input logic [MAP_OFFSET_W-1:0] offset,
    input logic step_take,
    input logic acquire_valid,
    input logic forward_valid,
    input logic backward_valid,
    input logic acquire_step,
    input logic forward_step,
    input logic backward_step,
    input logic [MAP_BANKS-1:0][MAP_BANK_W-1:0] bank_role,
    input logic forward_acs,
    input logic backward_acs,
    input logic result_valid,
    input logic [MAP_REACH_W-1:0] alpha_reach,
    input logic [MAP_REACH_W-1:0] beta_reach,
    input logic alpha_reverse,
    input logic [MAP_OFFSET_W-1:0] alpha_offset,
    input logic output_reverse,
    input logic [MAP_OFFSET_W-1:0] output_offset,
    input logic output_deliver
);

  localparam int unsigned PASSES = 4;
  localparam int unsigned BACKWARD_LAG = 3;
  localparam int unsigned STREAM_MAX = 1 << MAP_COUNT_W;
  localparam int unsigned LAG = 4 * MAP_WINDOW;
  localparam int unsigned PIPELINE = 9;

  localparam llr_t LLR_NEVER = llr_t'(-LLR_MAX - 1);

  typedef logic [MAP_COUNT_W-1:0] count_t;
  typedef logic [MAP_REACH_W-1:0] reach_t;

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_llr_a != LLR_NEVER && in_llr_b != LLR_NEVER)
  else $error("LLR of -32 at the engine input");

  // Follow the stream at the step interface
  logic drop;
  logic stream_open;
  logic stream_ended;
  logic stream_known;
  logic stream_terminated;
  count_t length;
  count_t delivered;
  logic [SISO_TAG_W-1:0] tag_of[STREAM_MAX];
  logic step_in_stream;

  assign drop = kill || (in_valid && in_first);
  assign step_in_stream = in_valid && !kill && (in_first || (stream_open && !stream_ended));

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      stream_open <= 1'b0;
    end else if (in_valid && in_first) begin
      stream_open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_in_stream) begin
      tag_of[in_first?'0 : length] <= in_tag;
      length <= in_first ? count_t'(1) : length + count_t'(1);
      stream_ended <= in_end;
      stream_terminated <= in_end && in_last && mode == MODE_OUTER;
      if (in_first) begin
        stream_known <= in_known_start;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop) begin
      delivered <= '0;
    end else if (out_valid) begin
      delivered <= delivered + count_t'(1);
    end
  end

  a_step_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_first && !kill |-> stream_open && !stream_ended)
  else $error("step outside a stream without in_first");

  // Check the results against the stream in step order
  a_result_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> stream_open && delivered < length)
  else $error("result without an undelivered step of the stream");

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && stream_open && delivered < length |-> out_tag == tag_of[delivered])
  else $error("result tag %h in place of step %0d tag %h", out_tag, delivered, tag_of[delivered]);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy == (stream_open && (!stream_ended || delivered < length)))
  else $error("busy %0d with %0d of %0d steps delivered", busy, delivered, length);

  // Check that each result leaves 4L advances and the fixed pipeline after its step
  count_t advances;
  logic advance;
  logic [PIPELINE-1:0] due;

  assign advance = !kill && ((in_valid && in_first) || (stream_open && (stream_ended || in_valid)));

  always_ff @(posedge clk) begin
    if (advance) begin
      advances <= (in_valid && in_first) ? count_t'(1) : advances + count_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      due <= '0;
    end else begin
      due <= {
        due[PIPELINE-2:0],
        advance && !(in_valid && in_first) &&
          advances >= count_t'(LAG) && advances - count_t'(LAG) < length
      };
    end
  end

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == due[PIPELINE-1])
  else $error("result %0d where %0d was due", out_valid, due[PIPELINE-1]);

  // Check that a recursion steps only two clocks after an advance and never after a drop, because
  // a bubble stops every recursion and a kill or a new stream drops the earlier one at once
  logic [2:1] advance_line;
  logic drop_q;

  always_ff @(posedge clk) begin
    advance_line <= {advance_line[1], advance};
    drop_q <= drop;
  end

  a_recursion_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
    acquire_step || forward_step || backward_step |-> advance_line[2] && !drop_q)
  else
    $error(
        "recursion step (acquisition %0d, forward %0d, backward %0d) without an advance",
        acquire_step,
        forward_step,
        backward_step
    );

  // Check one access per window bank per clock, each in the role of its pass
  logic [PASSES-1:0] pass_access;

  assign pass_access = {backward_valid, forward_valid, acquire_valid, step_take};

  for (genvar bank = 0; bank < MAP_BANKS; bank++) begin : g_bank
    logic [PASSES-1:0] access;

    for (genvar pass = 0; pass < PASSES; pass++) begin : g_pass
      assign access[pass] = pass_access[pass] &&
          period[MAP_BANK_W-1:0] - MAP_BANK_W'(pass) == MAP_BANK_W'(bank);
    end

    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(access))
    else $error("window bank %0d accessed %b in one clock", bank, access);
  end

  for (genvar pass = 0; pass < PASSES; pass++) begin : g_role
    a_bank_role :
    assert property (@(posedge clk) disable iff (!rst_n)
      pass_access[pass] |->
        bank_role[period[MAP_BANK_W-1:0] - MAP_BANK_W'(pass)] == MAP_BANK_W'(pass))
    else $error("pass %0d reads a bank in another role", pass);
  end

  // Check that every buffer entry read was written in this stream
  logic [MAP_WINDOW-1:0] alpha_written;
  logic [MAP_WINDOW-1:0] output_written;
  logic [MAP_OFFSET_W-1:0] alpha_address;
  logic [MAP_OFFSET_W-1:0] output_address;
  logic output_write;

  assign alpha_address  = alpha_reverse ? ~alpha_offset : alpha_offset;
  assign output_address = output_reverse ? ~output_offset : output_offset;
  assign output_write   = result_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      alpha_written  <= '0;
      output_written <= '0;
    end else begin
      if (forward_acs) begin
        alpha_written[alpha_address] <= 1'b1;
      end
      if (output_write) begin
        output_written[output_address] <= 1'b1;
      end
    end
  end

  a_alpha_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    backward_acs |-> alpha_written[alpha_address])
  else $error("alpha buffer entry %0d read before this stream wrote it", alpha_address);

  a_output_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    output_deliver |-> output_written[output_address])
  else $error("output buffer entry %0d read before this stream wrote it", output_address);

  // Check the flags of the backward step against its place in the stream
  count_t backward_position;
  count_t [2:1] backward_line;
  reach_t alpha_expected;
  reach_t beta_expected;
  count_t to_end;

  assign backward_position = {period - (MAP_COUNT_W - MAP_OFFSET_W)'(BACKWARD_LAG), ~offset};

  always_ff @(posedge clk) begin
    backward_line <= {backward_line[1], backward_position};
  end

  always_comb begin
    alpha_expected = reach_t'(NU_MAX);
    if (stream_known && backward_line[2] < count_t'(NU_MAX)) begin
      alpha_expected = reach_t'(backward_line[2]);
    end
    to_end = length - backward_line[2] - count_t'(1);
    beta_expected = reach_t'(NU_MAX);
    if (stream_ended && stream_terminated && to_end < count_t'(NU_MAX)) begin
      beta_expected = reach_t'(to_end);
    end
  end

  a_alpha_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    backward_acs |-> alpha_reach == alpha_expected)
  else
    $error(
        "alpha of step %0d flagged from %0d steps, %0d expected",
        backward_line[2],
        alpha_reach,
        alpha_expected
    );

  a_beta_flags :
  assert property (@(posedge clk) disable iff (!rst_n) backward_acs |-> beta_reach == beta_expected)
  else
    $error(
        "beta after step %0d flagged from %0d steps, %0d expected",
        backward_line[2],
        beta_reach,
        beta_expected
    );

endmodule

bind rsc_map_engine rsc_map_engine_chk u_map_engine_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mode          (siso.mode),
    .in_valid      (siso.in_valid),
    .in_first      (siso.in_first),
    .in_known_start(siso.in_known_start),
    .in_last       (siso.in_last),
    .in_end        (siso.in_end),
    .in_tag        (siso.in_tag),
    .in_llr_a      (siso.in_llr_a),
    .in_llr_b      (siso.in_llr_b),
    .kill          (siso.kill),
    .busy          (siso.busy),
    .out_valid     (siso.out_valid),
    .out_tag       (siso.out_tag),
    .period        (period),
    .offset        (offset),
    .step_take     (step_take),
    .acquire_valid (acquire_valid),
    .forward_valid (forward_valid),
    .backward_valid(backward_valid),
    .acquire_step  (acquire_pass.valid),
    .forward_step  (forward_pass.valid),
    .backward_step (backward_pass.valid),
    .bank_role     (bank_role),
    .forward_acs   (forward_acs),
    .backward_acs  (backward_acs),
    .result_valid  (result_valid),
    .alpha_reach   (alpha_read.reach),
    .beta_reach    (beta_reach),
    .alpha_reverse (line_reverse[ALPHA_STAGE]),
    .alpha_offset  (line_offset[ALPHA_STAGE]),
    .output_reverse(line_reverse[OUTPUT_STAGE]),
    .output_offset (line_offset[OUTPUT_STAGE]),
    .output_deliver(line_deliver[OUTPUT_STAGE])
);
