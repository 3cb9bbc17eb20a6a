// SISO engine checker

module rsc_siso_chk
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,
    input siso_mode_e mode,
    input rel_rule_e rule,
    input logic [SCALE_W-1:0] scale,
    input trellis_t trellis,
    input logic [STEPS-1:0] in_valid,
    input logic [STEPS-1:0] in_first,
    input logic [STEPS-1:0] in_known_start,
    input logic [STEPS-1:0] in_last,
    input logic in_flush,
    input llr_t [STEPS-1:0] in_llr_a,
    input llr_t [STEPS-1:0] in_llr_b,
    input logic [STEPS-1:0][SISO_TAG_W-1:0] in_tag,
    input logic [STEPS-1:0] xchg_step,
    input logic [STEPS-1:0] xchg_flush,
    input logic [STEPS-1:0] out_valid,
    input logic [STEPS-1:0][SISO_TAG_W-1:0] out_tag
);

  localparam int unsigned LATENCY = 6;
  localparam int unsigned RESULT_CLOCKS = 22;
  localparam int unsigned XCHG_LATENCY = 3;
  localparam int unsigned COUNT_W = $clog2(TB_DEPTH) + 1;
  localparam int unsigned STAGE_W = $clog2(TB_DEPTH) + 1;
  localparam llr_t LLR_NEVER = llr_t'(-LLR_MAX - 1);

  typedef logic [SISO_TAG_W-1:0] tag_t;

  // Check the step flags
  a_flags_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (~in_valid & (in_first | in_known_start | in_last)) == '0)
  else $error("step flag without its in_valid");

  a_flush_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) in_flush |-> in_valid == '0)
  else $error("in_flush together with in_valid");

  for (genvar s = 0; s < STEPS; s++) begin : g_step
    a_llr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_valid[s] |-> in_llr_a[s] != LLR_NEVER && in_llr_b[s] != LLR_NEVER)
    else $error("LLR of -32 at the engine input of step %0d", s);
  end

  // Take the steps of a clock in order
  logic window_open;
  logic open_after;
  logic outside_window;
  logic lead_first;

  always_comb begin
    open_after = window_open;
    outside_window = 1'b0;
    lead_first = 1'b0;
    for (int s = STEPS - 1; s >= 0; s--) begin
      if (in_valid[s]) begin
        lead_first = in_first[s];
      end
    end
    for (int s = 0; s < STEPS; s++) begin
      if (in_valid[s]) begin
        outside_window |= !open_after && !in_first[s];
        open_after = !in_last[s];
      end
    end
  end

  // Track the open window and configuration changes
  logic config_dirty;
  logic [LATENCY-1:0] in_flight;
  logic [LATENCY-1:0][STEPS-1:0] slot_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      config_dirty <= 1'b0;
      in_flight <= '0;
      slot_flight <= '0;
    end else begin
      in_flight   <= {in_flight[LATENCY-2:0], |in_valid || in_flush};
      slot_flight <= {slot_flight[LATENCY-2:0], in_valid | {STEPS{in_flush}}};
      window_open <= open_after;
      if (|in_valid) begin
        config_dirty <= 1'b0;
      end
      if ($changed({mode, rule, scale, trellis}) && !(|in_valid && lead_first)) begin
        config_dirty <= 1'b1;
      end
    end
  end

  // Check that the exchange moves only on the steps and flush clocks that came in
  logic [XCHG_LATENCY-1:0][STEPS-1:0] valid_line;
  logic [XCHG_LATENCY-1:0] flush_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
      flush_line <= '0;
    end else begin
      valid_line <= {valid_line[XCHG_LATENCY-2:0], in_valid};
      flush_line <= {flush_line[XCHG_LATENCY-2:0], in_flush};
    end
  end

  a_step_taken :
  assert property (@(posedge clk) disable iff (!rst_n) xchg_step == valid_line[XCHG_LATENCY-1])
  else $error("exchange steps %b where the input had %b", xchg_step, valid_line[XCHG_LATENCY-1]);

  a_flush_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    xchg_flush != '0 |-> flush_line[XCHG_LATENCY-1] && xchg_step == '0)
  else $error("exchange flush step without a flush clock");

  a_window_start :
  assert property (@(posedge clk) disable iff (!rst_n) !outside_window)
  else $error("step outside a window without in_first");

  // The output stage reads the configuration five clocks after a step or flush clock
  a_config_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {mode, rule, scale, trellis}
  ) |-> in_flight[LATENCY-2:0] == '0 && !in_flush && (in_valid == '0 || lead_first))
  else $error("configuration changed while the engine was busy");

  a_config_new_window :
  assert property (@(posedge clk) disable iff (!rst_n) |in_valid && config_dirty |-> lead_first)
  else $error("configuration changed inside a window");

  // Predict the deliveries from the step history, one per step slot
  logic [COUNT_W-1:0] window_steps;
  logic [STAGE_W-1:0] flush_stage;
  tag_t [TB_DEPTH-1:0] history;
  logic [COUNT_W-1:0] steps_next;
  logic [STAGE_W-1:0] stage_next;
  tag_t [TB_DEPTH-1:0] history_next;
  logic [STEPS-1:0] expect_valid;
  tag_t [STEPS-1:0] expect_tag;
  int unsigned clock_count;
  int unsigned entry_clock[TB_DEPTH];
  int unsigned entry_slot[TB_DEPTH];
  int unsigned entry_clock_next[TB_DEPTH];
  int unsigned entry_slot_next[TB_DEPTH];
  int unsigned expect_clock[STEPS];
  int unsigned expect_slot[STEPS];
  logic [LATENCY-1:0][STEPS-1:0] expect_line;
  tag_t [LATENCY-1:0][STEPS-1:0] expect_tag_line;

  always_comb begin
    steps_next = window_steps;
    stage_next = flush_stage;
    history_next = history;
    entry_clock_next = entry_clock;
    entry_slot_next = entry_slot;
    expect_valid = '0;
    expect_tag = '0;
    expect_clock = '{default: 0};
    expect_slot = '{default: 0};
    for (int s = 0; s < STEPS; s++) begin
      if (in_valid[s]) begin
        if (in_first[s]) begin
          steps_next = COUNT_W'(1);
        end else if (steps_next != COUNT_W'(TB_DEPTH)) begin
          steps_next = steps_next + COUNT_W'(1);
        end
        expect_valid[s] = steps_next == COUNT_W'(TB_DEPTH);
        expect_tag[s] = history_next[TB_DEPTH-2];
        expect_clock[s] = entry_clock_next[TB_DEPTH-2];
        expect_slot[s] = entry_slot_next[TB_DEPTH-2];
        stage_next = in_last[s] ? STAGE_W'(TB_DEPTH - 1) : '0;
        history_next = {history_next[TB_DEPTH-2:0], in_tag[s]};
        for (int k = TB_DEPTH - 1; k > 0; k--) begin
          entry_clock_next[k] = entry_clock_next[k-1];
          entry_slot_next[k]  = entry_slot_next[k-1];
        end
        entry_clock_next[0] = clock_count;
        entry_slot_next[0]  = s;
      end else if (in_flush && stage_next != '0) begin
        expect_valid[s] = 32'(steps_next) >= 32'(stage_next);
        expect_tag[s] = history_next[stage_next-STAGE_W'(1)];
        expect_clock[s] = entry_clock_next[stage_next-STAGE_W'(1)];
        expect_slot[s] = entry_slot_next[stage_next-STAGE_W'(1)];
        stage_next = stage_next - STAGE_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_steps <= '0;
      flush_stage  <= '0;
      expect_line  <= '0;
    end else begin
      window_steps <= steps_next;
      flush_stage  <= stage_next;
      expect_line  <= {expect_line[LATENCY-2:0], expect_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_tag_line <= {expect_tag_line[LATENCY-2:0], expect_tag};
    history <= history_next;
    entry_clock <= entry_clock_next;
    entry_slot <= entry_slot_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_count <= 0;
    end else begin
      clock_count <= clock_count + 1;
    end
  end

  // Queue the expected results and check that they leave in step order, the lower slot of a
  // clock first
  localparam int unsigned ORDER_DEPTH = 64;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  tag_t order_tag[ORDER_DEPTH];
  logic [ORDER_W:0] order_head;
  logic [ORDER_W:0] order_tail;
  logic [STEPS:0][ORDER_W:0] order_index;
  logic [STEPS:0][ORDER_W:0] push_index;

  always_comb begin
    order_index[0] = order_head;
    push_index[0]  = order_tail;
    for (int s = 0; s < STEPS; s++) begin
      order_index[s+1] = order_index[s] + (ORDER_W + 1)'(out_valid[s]);
      push_index[s+1]  = push_index[s] + (ORDER_W + 1)'(expect_valid[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
    end else begin
      order_head <= order_index[STEPS];
      order_tail <= push_index[STEPS];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < STEPS; s++) begin
      if (expect_valid[s]) begin
        order_tag[push_index[s][ORDER_W-1:0]] <= expect_tag[s];
      end
    end
  end

  logic [ORDER_W:0] owed;

  assign owed = order_tail - order_head;

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(owed) <= ORDER_DEPTH)
  else $error("more than %0d results owed", ORDER_DEPTH);

  for (genvar s = 0; s < STEPS; s++) begin : g_order
    a_result_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[s] |-> order_index[s] != order_tail &&
        out_tag[s] == order_tag[order_index[s][ORDER_W-1:0]])
    else
      $error(
          "result %0d tag %0h where %0h was next in step order",
          s,
          out_tag[s],
          order_tag[order_index[s][ORDER_W-1:0]]
      );
  end

  if (STEPS == 1) begin : g_read_order
    a_delivery :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == expect_line[LATENCY-1])
    else $error("out_valid %b where %b was expected", out_valid, expect_line[LATENCY-1]);

    a_delivery_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[0] |-> out_tag[0] == expect_tag_line[LATENCY-1][0])
    else $error("out_tag %0h where %0h was expected", out_tag[0], expect_tag_line[LATENCY-1][0]);

    a_no_idle_output :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[0] |-> slot_flight[LATENCY-1][0])
    else $error("result without its step or a flush clock");
  end else begin : g_step_order
    typedef struct {
      tag_t tag;
      int unsigned ready;
      int unsigned due;
      int unsigned slot;
    } delivery_t;

    delivery_t pending[$];
    int unsigned previous_clock;
    int unsigned previous_slot;

    // Queue every read in step order. A result must come exactly RESULT_CLOCKS after its step in
    // that step's slot when its read and the result before it leave room for that, and otherwise
    // next in order.
    always @(posedge clk) begin
      if (!rst_n) begin
        pending.delete();
        previous_clock = 0;
        previous_slot  = 0;
      end else begin
        for (int s = 0; s < STEPS; s++) begin
          if (out_valid[s]) begin
            if (pending.size() == 0) begin
              $error("result %0d with tag %0h and no read", s, out_tag[s]);
            end else begin
              delivery_t want;
              logic in_time;
              want = pending.pop_front();
              if (out_tag[s] != want.tag) begin
                $error("out_tag %0h of result %0d where %0h was expected", out_tag[s], s, want.tag);
              end
              in_time = want.ready <= want.due && (previous_clock < want.due ||
                  (previous_clock == want.due && previous_slot < want.slot));
              if (in_time && (clock_count != want.due || s != want.slot)) begin
                $error("tag %0h in result %0d at clock %0d where result %0d at clock %0d was due",
                       out_tag[s], s, clock_count, want.slot, want.due);
              end
              if (clock_count < want.ready || clock_count < want.due) begin
                $error("tag %0h at clock %0d before its read or due clock", out_tag[s],
                       clock_count);
              end
              previous_clock = clock_count;
              previous_slot  = s;
            end
          end
        end
        for (int s = 0; s < STEPS; s++) begin
          if (expect_valid[s]) begin
            pending.push_back('{tag: expect_tag[s], ready: clock_count + LATENCY,
                              due: expect_clock[s] + RESULT_CLOCKS, slot: expect_slot[s]});
          end
        end
      end
    end
  end

endmodule

bind rsc_siso_engine rsc_siso_chk #(
    .STEPS(STEPS)
) u_siso_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mode          (siso.mode),
    .rule          (siso.rule),
    .scale         (siso.scale),
    .trellis       (siso.trellis),
    .in_valid      (siso.in_valid),
    .in_first      (siso.in_first),
    .in_known_start(siso.in_known_start),
    .in_last       (siso.in_last),
    .in_flush      (siso.in_flush),
    .in_llr_a      (siso.in_llr_a),
    .in_llr_b      (siso.in_llr_b),
    .in_tag        (siso.in_tag),
    .xchg_step     (xchg_step),
    .xchg_flush    (xchg_flush),
    .out_valid     (siso.out_valid),
    .out_tag       (siso.out_tag)
);
