// Outer step gearbox of one lane

module rsc_outer_gearbox
  import rsc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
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
    output logic       ready,
    input  logic [1:0] reserve,
    input  logic [1:0] push_count,
    input  llr_t       push_value0,
    input  llr_t       push_value1,
    input  logic       push_owned,
    input  logic       push_final0,
    input  logic       push_final1,
    input  logic       read_failed,
    input  logic       data_done,

    // Engine steps
    output logic                  step_valid,
    output logic                  step_first,
    output logic                  step_known,
    output logic                  step_last,
    output logic                  step_end,
    output logic                  step_flush,
    output llr_t                  step_a,
    output llr_t                  step_b,
    output logic [SISO_TAG_W-1:0] step_tag
);

  localparam int unsigned SLACK = 2;
  localparam int unsigned FLUSH_W = $clog2(TB_DEPTH);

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
  logic [1:0] pop;
  entry_t head0;
  entry_t head1;
  logic [COUNT_W-1:0] reserved;

  // Count a value from its reservation, because the reader's data follows two clocks later
  assign ready = count + reserved <= COUNT_W'(DEPTH - SLACK);
  assign head0 = fifo[rd_ptr];
  assign head1 = fifo[rd_ptr+1'b1];

  // Write one or two values
  always_ff @(posedge clk) begin
    if (push_count != 2'd0) begin
      fifo[wr_ptr] <= '{value: push_value0, owned: push_owned, final_value: push_final0};
    end
    if (push_count == 2'd2) begin
      fifo[wr_ptr+1'b1] <= '{value: push_value1, owned: push_owned, final_value: push_final1};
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

  // Puncture pattern of the current and the next step
  logic [2:0] phase_step;
  logic [2:0] next_phase_step;
  logic [STEP_W-1:0] step;
  logic keep0;
  logic keep1;
  logic [1:0] need;
  logic [1:0] need_next;
  logic [STEP_W-1:0] last_step;

  assign next_phase_step = (4'(phase_step) + 1'b1 == punct_period) ? '0 : phase_step + 1'b1;
  assign keep0 = punct_mask[{phase_step, 1'b0}];
  assign keep1 = punct_mask[{phase_step, 1'b1}];
  assign need = 2'(keep0) + 2'(keep1);
  assign need_next = 2'(punct_mask[{next_phase_step, 1'b0}]) + 2'(punct_mask[{next_phase_step, 1'b1}]);
  assign last_step = STEP_W'(k) + STEP_W'(TAIL_STEPS - 1);

  // Assemble steps, dropping a leading value of the previous step
  logic active;
  logic first_pending;
  logic drop_pending;
  logic enough;
  logic emit;
  logic is_last;
  logic drop;

  assign enough = count >= COUNT_W'(need);
  assign drop = active && drop_pending && count != '0;
  assign emit = active && !drop_pending && enough &&
      (count >= COUNT_W'(need) + COUNT_W'(need_next) || data_done || step == last_step);
  assign is_last = step == last_step || (data_done && count - COUNT_W'(need) < COUNT_W'(need_next));
  assign pop = drop ? 2'd1 : (emit ? need : 2'd0);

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
    end else if (drop || emit) begin
      phase_step <= next_phase_step;
      step       <= step + 1'b1;
      if (drop) begin
        drop_pending <= 1'b0;
      end
      if (emit) begin
        first_pending <= 1'b0;
        if (is_last) begin
          active <= 1'b0;
        end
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

  // Count the flush clocks
  logic [FLUSH_W-1:0] flush_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      flush_left <= '0;
    end else begin
      step_valid <= emit && !kill && !halted;
      if (kill) begin
        flush_left <= '0;
      end else if (step_valid && step_last) begin
        flush_left <= FLUSH_W'(TB_DEPTH - 1);
      end else if (flush_left != '0) begin
        flush_left <= flush_left - 1'b1;
      end
    end
  end

  // Flush after the trellis end
  assign step_flush = flush_left != '0;

  // Present the step, punctured bits as zero priors
  always_ff @(posedge clk) begin
    outer_tag_t tag;
    llr_t second_value;
    logic second_owned;
    second_value   = keep0 ? head1.value : head0.value;
    second_owned   = keep0 ? head1.owned : head0.owned;
    tag            = '0;
    tag.half_id    = half_id;
    tag.own_a      = keep0 && head0.owned;
    tag.own_b      = keep1 && second_owned;
    tag.info       = head0.owned && step < STEP_W'(k);
    tag.final_step = head0.final_value || (need == 2'd2 && head1.final_value);
    step_first <= first_pending;
    step_known <= first_pending && step == '0;
    step_last  <= step == last_step;
    step_end   <= is_last;
    step_a     <= keep0 ? head0.value : '0;
    step_b     <= keep1 ? second_value : '0;
    step_tag   <= tag;
  end

endmodule
