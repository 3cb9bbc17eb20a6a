// Reliability exchange unit

module rsc_rtu
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1,
    // Stages per row. The engine keeps the traceback depth, and only the layout top sets fewer.
    parameter int unsigned DEPTH = TB_DEPTH
) (
    input logic clk,

    input siso_mode_e mode,
    input rel_rule_e rule,
    input logic [NU_W-1:0] nu,

    input logic [STEPS-1:0] xchg_valid,
    input logic [STEPS-1:0][M_MAX-1:0] xchg_win,
    input rel_t [STEPS-1:0][M_MAX-1:0] xchg_delta,
    input logic [STEPS-1:0][M_MAX-1:0][DEPTH-1:0] differ_r0,
    input logic [STEPS-1:0][M_MAX-1:0][DEPTH-1:0] differ_r1,

    output rel_t [STEPS-1:0][M_MAX-1:0] exit_r0,
    output rel_t [STEPS-1:0][M_MAX-1:0] exit_r1
);

  localparam int unsigned BITS = 2;

  typedef rel_t [BITS-1:0][M_MAX-1:0][DEPTH-1:0] rows_t;

  // Hold the reliability rows per bit, stage 0 newest
  rows_t reliability;
  logic [STEPS-1:0][BITS-1:0] bit_enable;
  logic [BITS-1:0] row_enable;

  // Update the second bit only in the outer code
  always_comb begin
    row_enable = '0;
    for (int s = 0; s < STEPS; s++) begin
      bit_enable[s][0] = xchg_valid[s];
      bit_enable[s][1] = xchg_valid[s] && mode == MODE_OUTER;
      row_enable |= bit_enable[s];
    end
  end

  // Apply the updates of a clock in step order, each on the rows the previous one left
  for (genvar s = 0; s < STEPS; s++) begin : g_update
    rows_t rows_in;
    rows_t rows_out;

    if (s == 0) begin : g_registered
      assign rows_in = reliability;
    end else begin : g_chained
      assign rows_in = g_update[s-1].rows_out;
    end

    for (genvar b = 0; b < BITS; b++) begin : g_bit
      for (genvar q = 0; q < M_MAX; q++) begin : g_state
        rel_t [DEPTH-1:0] row0;
        rel_t [DEPTH-1:0] row1;
        logic [DEPTH-1:0] differ;
        rel_t [DEPTH-1:0] next_row;

        assign differ = (b == 0) ? differ_r0[s][q] : differ_r1[s][q];

        // Select the predecessor rows for this trellis size
        assign row0   = rows_in[b][q>>1];

        always_comb begin
          row1 = rows_in[b][pred1(q, NU_MAX)];
          for (int memory = 1; memory < NU_MAX; memory++) begin
            if (pred1_moves(q, memory) && nu == NU_W'(memory)) begin
              row1 = rows_in[b][pred1(q, memory)];
            end
          end
        end

        // Update every stage from the survivor and competitor rows. One add covers both rules,
        // with the competitor term set to 0 where the decisions differ and to 63 under the
        // Hagenauer rule where they agree. The sum is compared unsaturated, because a sum above
        // 63 exceeds every survivor reliability and loses the minimum either way.
        always_comb begin
          rel_t survivor;
          rel_t competitor;
          rel_t addend;
          logic [REL_W:0] bound;

          next_row[0] = differ[0] ? xchg_delta[s][q] : rel_t'(REL_MAX);
          for (int k = 1; k < DEPTH; k++) begin
            survivor   = xchg_win[s][q] ? row1[k-1] : row0[k-1];
            competitor = xchg_win[s][q] ? row0[k-1] : row1[k-1];
            if (differ[k]) begin
              addend = '0;
            end else if (rule == RULE_BATTAIL) begin
              addend = competitor;
            end else begin
              addend = rel_t'(REL_MAX);
            end
            bound = {1'b0, xchg_delta[s][q]} + {1'b0, addend};
            next_row[k] = (bound < {1'b0, survivor}) ? bound[REL_W-1:0] : survivor;
          end
        end

        assign rows_out[b][q] = bit_enable[s][b] ? next_row : rows_in[b][q];
      end
    end
  end

  // Rows are not set to 63 at a window start, because a stage that holds no step of the window
  // is never delivered and never feeds a stage that does.
  always_ff @(posedge clk) begin
    for (int b = 0; b < BITS; b++) begin
      if (row_enable[b]) begin
        reliability[b] <= g_update[STEPS-1].rows_out[b];
      end
    end
  end

  // Register the oldest stage as each update but the last leaves it. The first step of a full
  // clock is read from the exchange as its own update left it, one clock later.
  for (genvar s = 0; s < STEPS; s++) begin : g_exit
    rel_t [BITS-1:0][M_MAX-1:0] column;

    if (s == STEPS - 1) begin : g_last
      for (genvar b = 0; b < BITS; b++) begin : g_bit
        for (genvar q = 0; q < M_MAX; q++) begin : g_state
          assign column[b][q] = reliability[b][q][DEPTH-1];
        end
      end
    end else begin : g_earlier
      always_ff @(posedge clk) begin
        for (int b = 0; b < BITS; b++) begin
          if (bit_enable[s][b]) begin
            for (int q = 0; q < M_MAX; q++) begin
              column[b][q] <= g_update[s].rows_out[b][q][DEPTH-1];
            end
          end
        end
      end
    end

    assign exit_r0[s] = column[0];
    assign exit_r1[s] = column[1];
  end

endmodule
