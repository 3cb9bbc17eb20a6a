// SISO engine checker

module rsc_siso_chk
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input siso_mode_e mode,
    input rel_rule_e rule,
    input logic [SCALE_W-1:0] scale,
    input trellis_t trellis,
    input logic in_valid,
    input logic in_first,
    input logic in_known_start,
    input logic in_last,
    input logic in_flush,
    input llr_t in_llr_a,
    input llr_t in_llr_b,
    input logic [SISO_TAG_W-1:0] in_tag,
    input logic out_valid,
    input logic [SISO_TAG_W-1:0] out_tag
);

  localparam int unsigned LATENCY = 6;
  localparam int unsigned COUNT_W = $clog2(TB_DEPTH) + 1;
  localparam int unsigned STAGE_W = $clog2(TB_DEPTH) + 1;
  localparam llr_t LLR_NEVER = llr_t'(-LLR_MAX - 1);

  typedef logic [SISO_TAG_W-1:0] tag_t;

  // Check the step flags
  a_flags_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    !in_valid |-> !in_first && !in_known_start && !in_last)
  else $error("step flag without in_valid");

  a_flush_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) in_flush |-> !in_valid)
  else $error("in_flush together with in_valid");

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_llr_a != LLR_NEVER && in_llr_b != LLR_NEVER)
  else $error("LLR of -32 at the engine input");

  // Track the open window and configuration changes
  logic window_open;
  logic config_dirty;
  logic [LATENCY-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      config_dirty <= 1'b0;
      in_flight <= '0;
    end else begin
      in_flight <= {in_flight[LATENCY-2:0], in_valid || in_flush};
      if (in_valid) begin
        window_open  <= !in_last;
        config_dirty <= 1'b0;
      end
      if ($changed({mode, rule, scale, trellis}) && !(in_valid && in_first)) begin
        config_dirty <= 1'b1;
      end
    end
  end

  a_window_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !window_open |-> in_first)
  else $error("step outside a window without in_first");

  // The output stage reads the configuration five clocks after a step or flush clock
  a_config_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {mode, rule, scale, trellis}
  ) |-> in_flight[LATENCY-2:0] == '0 && !in_flush && (!in_valid || in_first))
  else $error("configuration changed while the engine was busy");

  a_config_new_window :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && config_dirty |-> in_first)
  else $error("configuration changed inside a window");

  // Predict the deliveries from the step history
  logic [COUNT_W-1:0] window_steps;
  logic [STAGE_W-1:0] flush_stage;
  tag_t [TB_DEPTH-1:0] history;
  logic expect_valid;
  tag_t expect_tag;
  logic [LATENCY-1:0] expect_line;
  tag_t [LATENCY-1:0] expect_tag_line;
  logic [COUNT_W-1:0] steps_after;

  assign steps_after = in_first ? COUNT_W'(1)
                     : (window_steps == COUNT_W'(TB_DEPTH)) ? window_steps
                     : window_steps + COUNT_W'(1);

  always_comb begin
    expect_valid = 1'b0;
    expect_tag   = '0;
    if (in_valid) begin
      expect_valid = steps_after == COUNT_W'(TB_DEPTH);
      expect_tag   = (TB_DEPTH > 1) ? history[TB_DEPTH-2] : in_tag;
    end else if (in_flush && flush_stage != '0) begin
      expect_valid = 32'(window_steps) >= 32'(flush_stage);
      expect_tag   = history[flush_stage-STAGE_W'(1)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_steps <= '0;
      flush_stage  <= '0;
      expect_line  <= '0;
    end else begin
      expect_line <= {expect_line[LATENCY-2:0], expect_valid};
      if (in_valid) begin
        window_steps <= steps_after;
        flush_stage  <= in_last ? STAGE_W'(TB_DEPTH - 1) : '0;
      end else if (in_flush && flush_stage != '0) begin
        flush_stage <= flush_stage - STAGE_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_tag_line <= {expect_tag_line[LATENCY-2:0], expect_tag};
    if (in_valid) begin
      history <= {history[TB_DEPTH-2:0], in_tag};
    end
  end

  a_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expect_line[LATENCY-1])
  else $error("out_valid %0b where %0b was expected", out_valid, expect_line[LATENCY-1]);

  a_delivery_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_tag == expect_tag_line[LATENCY-1])
  else $error("out_tag %0h where %0h was expected", out_tag, expect_tag_line[LATENCY-1]);

  a_no_idle_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> in_flight[LATENCY-1])
  else $error("output without a step or flush clock");

endmodule

bind rsc_siso_engine rsc_siso_chk u_siso_chk (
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
    .out_valid     (siso.out_valid),
    .out_tag       (siso.out_tag)
);
