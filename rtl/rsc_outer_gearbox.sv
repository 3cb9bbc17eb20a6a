// Outer step gearbox of one lane

module rsc_outer_gearbox
  import rsc_pkg::*;
#(
    parameter  int unsigned STEPS   = 1,
    parameter  int unsigned DEPTH   = 16 * STEPS,
    localparam int unsigned VALUES  = 2 * STEPS,
    localparam int unsigned VALUE_W = $clog2(VALUES + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Half control and puncturing
    input logic                     start,
    input logic                     kill,
    input logic [    HALF_ID_W-1:0] half_id,
    input logic [          K_W-1:0] k,
    input logic [              3:0] punct_period,
    input logic [2*PUNCT_P_MAX-1:0] punct_mask,
    input logic [       STEP_W-1:0] rd_step,
    input logic [              3:0] rd_phase,

    // Values from the reader
    output logic               ready,
    input  logic [VALUE_W-1:0] reserve,
    input  logic [VALUE_W-1:0] push_count,
    input  llr_t [ VALUES-1:0] push_value,
    input  logic               push_owned,
    input  logic [ VALUES-1:0] push_final,
    input  logic               read_failed,
    input  logic               data_done,

    // Engine steps, step 0 of a clock first
    output logic [STEPS-1:0]                 step_valid,
    output logic [STEPS-1:0]                 step_first,
    output logic [STEPS-1:0]                 step_known,
    output logic [STEPS-1:0]                 step_last,
    output logic [STEPS-1:0]                 step_end,
    output logic                             step_flush,
    output llr_t [STEPS-1:0]                 step_a,
    output llr_t [STEPS-1:0]                 step_b,
    output logic [STEPS-1:0][SISO_TAG_W-1:0] step_tag
);

  localparam int unsigned SLACK = VALUES;
  localparam int unsigned FLUSH_CLOCKS = (TB_DEPTH - 1 + STEPS - 1) / STEPS;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_CLOCKS + 1);

  typedef struct packed {
    llr_t value;
    logic owned;
    logic final_value;
  } entry_t;

  // Value FIFO
  entry_t fifo[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] count;
  logic [VALUE_W-1:0] pop;
  logic [COUNT_W-1:0] reserved;

  // Count a value from its reservation, because the reader's data follows two clocks later
  assign ready = count + reserved <= COUNT_W'(DEPTH - SLACK);

  // Write the values of the reader in order
  always_ff @(posedge clk) begin
    for (int v = 0; v < VALUES; v++) begin
      if (v < 32'(push_count)) begin
        fifo[wr_ptr+PTR_W'(v)] <= '{
            value: push_value[v],
            owned: push_owned,
            final_value: push_final[v]
        };
      end
    end
  end

  // Move the pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      count    <= '0;
      reserved <= '0;
    end else if (start || kill) begin
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      count    <= '0;
      reserved <= '0;
    end else begin
      wr_ptr   <= wr_ptr + PTR_W'(push_count);
      rd_ptr   <= rd_ptr + PTR_W'(pop);
      count    <= count + COUNT_W'(push_count) - COUNT_W'(pop);
      reserved <= reserved + COUNT_W'(reserve) - COUNT_W'(push_count);
    end
  end

  // Puncture pattern of the steps of this clock and the one after them
  logic [STEPS:0][2:0] phase;
  logic [STEPS:0] keep0;
  logic [STEPS:0] keep1;
  logic [STEPS:0][1:0] need;
  logic [STEPS:0][COUNT_W-1:0] head_offset;
  logic [STEPS-1:0][STEP_W-1:0] step_index;
  logic [2:0] phase_step;
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] last_step;

  assign last_step = STEP_W'(k) + STEP_W'(TAIL_STEPS - 1);

  always_comb begin
    logic [2:0] next_phase;
    logic [1:0] next_need;
    logic [COUNT_W-1:0] next_offset;
    next_phase  = phase_step;
    next_offset = '0;
    for (int i = 0; i <= STEPS; i++) begin
      next_need      = 2'(punct_mask[{next_phase, 1'b0}]) + 2'(punct_mask[{next_phase, 1'b1}]);
      phase[i]       = next_phase;
      keep0[i]       = punct_mask[{next_phase, 1'b0}];
      keep1[i]       = punct_mask[{next_phase, 1'b1}];
      need[i]        = next_need;
      head_offset[i] = next_offset;
      next_offset    = next_offset + COUNT_W'(next_need);
      next_phase     = (4'(next_phase) + 1'b1 == punct_period) ? '0 : next_phase + 1'b1;
    end
    for (int i = 0; i < STEPS; i++) begin
      step_index[i] = step + STEP_W'(i);
    end
  end

  // Assemble steps, dropping a leading value of the previous step. A step waits for the values of
  // the next one, so that it knows whether it ends the stream.
  logic active;
  logic first_pending;
  logic drop_pending;
  logic drop;
  logic [STEPS-1:0] emit;
  logic [STEPS-1:0] is_last;
  logic [STEPS-1:0] ends;
  logic [VALUE_W-1:0] taken_values;
  logic [$clog2(STEPS+1)-1:0] taken_steps;

  assign drop = active && drop_pending && count != '0;

  always_comb begin
    logic allowed;
    logic last_step_here;
    logic [COUNT_W-1:0] through;
    logic [COUNT_W-1:0] lookahead;
    allowed      = active && !drop_pending;
    taken_values = '0;
    taken_steps  = '0;
    for (int i = 0; i < STEPS; i++) begin
      last_step_here = step_index[i] == last_step;
      through = head_offset[i] + COUNT_W'(need[i]);
      lookahead = through + COUNT_W'(need[i+1]);
      is_last[i] = last_step_here || (data_done && count < lookahead);
      emit[i] = allowed && count >= through && (count >= lookahead || data_done || last_step_here);
      ends[i] = emit[i] && is_last[i];
      if (emit[i]) begin
        taken_values = VALUE_W'(through);
        taken_steps  = taken_steps + 1'b1;
      end
      allowed = emit[i] && !is_last[i];
    end
  end

  assign pop = drop ? VALUE_W'(1) : taken_values;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active        <= 1'b0;
      first_pending <= 1'b0;
      drop_pending  <= 1'b0;
      phase_step    <= '0;
      step          <= '0;
    end else if (kill) begin
      active <= 1'b0;
    end else if (start) begin
      active        <= 1'b1;
      first_pending <= 1'b1;
      drop_pending  <= rd_phase[0] && punct_mask[{rd_phase[3:1], 1'b0}];
      phase_step    <= rd_phase[3:1];
      step          <= rd_step;
    end else if (drop) begin
      drop_pending <= 1'b0;
      phase_step   <= phase[1];
      step         <= step + 1'b1;
    end else if (emit[0]) begin
      first_pending <= 1'b0;
      phase_step    <= phase[taken_steps];
      step          <= step + STEP_W'(taken_steps);
      if (|ends) begin
        active <= 1'b0;
      end
    end
  end

  // Present no step from a failing read of the reader until the next half, because the failing
  // value can reach the head of the FIFO in the next clock, ahead of the kill
  logic halted;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      halted <= 1'b0;
    end else if (read_failed) begin
      halted <= 1'b1;
    end
  end

  // Count the flush clocks, each worth STEPS flush steps
  logic [FLUSH_W-1:0] flush_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= '0;
      flush_left <= '0;
    end else begin
      step_valid <= (kill || halted) ? '0 : emit;
      if (kill) begin
        flush_left <= '0;
      end else if (|(step_valid & step_last)) begin
        flush_left <= FLUSH_W'(FLUSH_CLOCKS);
      end else if (flush_left != '0) begin
        flush_left <= flush_left - 1'b1;
      end
    end
  end

  // Flush after the trellis end
  assign step_flush = flush_left != '0;

  // Present the steps, punctured bits as zero priors
  always_ff @(posedge clk) begin
    for (int i = 0; i < STEPS; i++) begin
      outer_tag_t tag;
      entry_t head0;
      entry_t head1;
      llr_t second_value;
      logic second_owned;
      head0          = fifo[rd_ptr+PTR_W'(head_offset[i])];
      head1          = fifo[rd_ptr+PTR_W'(head_offset[i])+1'b1];
      second_value   = keep0[i] ? head1.value : head0.value;
      second_owned   = keep0[i] ? head1.owned : head0.owned;
      tag            = '0;
      tag.half_id    = half_id;
      tag.own_a      = keep0[i] && head0.owned;
      tag.own_b      = keep1[i] && second_owned;
      tag.info       = head0.owned && step_index[i] < STEP_W'(k);
      tag.final_step = head0.final_value || (need[i] == 2'd2 && head1.final_value);
      step_first[i] <= i == 0 && first_pending;
      step_known[i] <= i == 0 && first_pending && step == '0;
      step_last[i]  <= step_index[i] == last_step;
      step_end[i]   <= is_last[i];
      step_a[i]     <= keep0[i] ? head0.value : '0;
      step_b[i]     <= keep1[i] ? second_value : '0;
      step_tag[i]   <= tag;
    end
  end

endmodule
