// Outer result gearbox checks

module rsc_out_gearbox_chk
  import rsc_pkg::*;
#(
    parameter  int unsigned STEPS      = 1,
    parameter  int unsigned DEC_DEPTH  = 33,
    localparam int unsigned WORD_W     = EXT_OFF_W - 1,
    localparam int unsigned DEC_ADDR_W = (DEC_DEPTH > 1) ? $clog2(DEC_DEPTH) : 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  start,
    input logic                                  done,
    input logic [     STEPS-1:0]                 r_valid,
    input logic [     STEPS-1:0]                 r_own_a,
    input logic [     STEPS-1:0]                 r_own_b,
    input logic [     STEPS-1:0]                 r_info,
    input llr_t [     STEPS-1:0]                 r_ext_a,
    input llr_t [     STEPS-1:0]                 r_ext_b,
    input logic [     STEPS-1:0]                 r_hard,
    input logic [     STEPS-1:0]                 o2i_req,
    input logic [     STEPS-1:0][    WORD_W-1:0] o2i_addr,
    input logic [     STEPS-1:0][EXT_PAIR_W-1:0] o2i_wdata,
    input logic [     STEPS-1:0][EXT_PAIR_W-1:0] o2i_wmask,
    input logic                                  dec_req,
    input logic [DEC_ADDR_W-1:0]                 dec_addr,
    input logic [DEC_WORD_W-1:0]                 dec_wdata
);

  localparam int unsigned POSITIONS = 1 << EXT_OFF_W;
  localparam int unsigned BITS = DEC_DEPTH * DEC_WORD_W;

  // The controller counts done as the end of a lane's half, so it must leave reset low
  a_done_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !done);

  // Number the owned extrinsics and the info-bit decisions of the half in step order, the lower
  // slot of a clock and its first code bit first
  llr_t shadow_value[POSITIONS];
  logic shadow_bit[BITS];
  int unsigned values_taken;
  int unsigned bits_taken;
  int unsigned words_written;
  int unsigned decision_words;
  llr_t [2*STEPS-1:0] new_value;
  logic [STEPS-1:0] new_bit;
  int unsigned new_values;
  int unsigned new_bits;

  always_comb begin
    new_value  = '0;
    new_bit    = '0;
    new_values = 0;
    new_bits   = 0;
    for (int i = 0; i < STEPS; i++) begin
      if (r_valid[i] && r_own_a[i]) begin
        new_value[new_values] = r_ext_a[i];
        new_values++;
      end
      if (r_valid[i] && r_own_b[i]) begin
        new_value[new_values] = r_ext_b[i];
        new_values++;
      end
      if (r_valid[i] && r_info[i]) begin
        new_bit[new_bits] = r_hard[i];
        new_bits++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      values_taken <= 0;
      bits_taken   <= 0;
    end else begin
      for (int k = 0; k < 2 * STEPS; k++) begin
        if (k < new_values && values_taken + k < POSITIONS) begin
          shadow_value[values_taken+k] <= new_value[k];
        end
      end
      for (int k = 0; k < STEPS; k++) begin
        if (k < new_bits && bits_taken + k < BITS) begin
          shadow_bit[bits_taken+k] <= new_bit[k];
        end
      end
      values_taken <= values_taken + new_values;
      bits_taken   <= bits_taken + new_bits;
    end
  end

  // Find the value of a position and the decision of a bit, from this clock or an earlier one
  function automatic logic value_matches(int unsigned position, llr_t value);
    if (position < values_taken) begin
      return position < POSITIONS && shadow_value[position] == value;
    end
    return position < values_taken + new_values && new_value[position-values_taken] == value;
  endfunction

  logic [STEPS-1:0] values_in_order;
  logic decisions_in_order;

  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      values_in_order[p] = 1'b1;
      for (int lane = 0; lane < 2; lane++) begin
        if (o2i_wmask[p][lane*LLR_W] && !value_matches(
                2 * int'(o2i_addr[p]) + lane, o2i_wdata[p][lane*LLR_W+:LLR_W]
            )) begin
          values_in_order[p] = 1'b0;
        end
      end
    end
    decisions_in_order = 1'b1;
    for (int b = 0; b < DEC_WORD_W; b++) begin
      int unsigned position;
      position = int'(dec_addr) * DEC_WORD_W + b;
      if (position < bits_taken) begin
        if (position >= BITS || shadow_bit[position] != dec_wdata[b]) decisions_in_order = 1'b0;
      end else if (position < bits_taken + new_bits) begin
        if (new_bit[position-bits_taken] != dec_wdata[b]) decisions_in_order = 1'b0;
      end
    end
  end

  // Count the words written, each once and in order, port A first
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      words_written  <= 0;
      decision_words <= 0;
    end else begin
      words_written  <= words_written + $countones(o2i_req);
      decision_words <= decision_words + 32'(dec_req);
    end
  end

  for (genvar p = 0; p < STEPS; p++) begin : g_port
    a_word_order :
    assert property (@(posedge clk) disable iff (!rst_n || start)
      o2i_req[p] |-> 32'(o2i_addr[p]) == words_written + p && o2i_req[0])
    else
      $error("port %0d writes word %0d where word %0d is next", p, o2i_addr[p], words_written + p);

    a_value_order :
    assert property (@(posedge clk) disable iff (!rst_n || start) o2i_req[p] |-> values_in_order[p])
    else $error("word %0d on port %0d holds values out of step order", o2i_addr[p], p);
  end

  a_decision_order :
  assert property (@(posedge clk) disable iff (!rst_n || start)
    dec_req |-> 32'(dec_addr) == decision_words && decisions_in_order)
  else $error("decision word %0d out of step order, word %0d is next", dec_addr, decision_words);

endmodule

bind rsc_out_gearbox rsc_out_gearbox_chk #(
    .STEPS    (STEPS),
    .DEC_DEPTH(DEC_DEPTH)
) u_out_gearbox_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .done     (done),
    .r_valid  (r_valid),
    .r_own_a  (r_own_a),
    .r_own_b  (r_own_b),
    .r_info   (r_info),
    .r_ext_a  (r_ext_a),
    .r_ext_b  (r_ext_b),
    .r_hard   (r_hard),
    .o2i_req  (o2i_req),
    .o2i_addr (o2i_addr),
    .o2i_wdata(o2i_wdata),
    .o2i_wmask(o2i_wmask),
    .dec_req  (dec_req),
    .dec_addr (dec_addr),
    .dec_wdata(dec_wdata)
);
