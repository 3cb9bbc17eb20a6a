// Hard-decision exchange unit

module rsc_htu
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,

    input siso_mode_e mode,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0][1:0] lab_m,
    input logic [M_MAX-1:0][1:0][1:0] lab_c,

    input logic [STEPS-1:0] xchg_valid,
    input logic [STEPS-1:0][M_MAX-1:0] xchg_win,

    output logic [STEPS-1:0][M_MAX-1:0][TB_DEPTH-1:0] differ_r0,
    output logic [STEPS-1:0][M_MAX-1:0][TB_DEPTH-1:0] differ_r1,

    output logic [STEPS-1:0][M_MAX-1:0] exit_hm,
    output logic [STEPS-1:0][M_MAX-1:0] exit_hc1,
    output logic [STEPS-1:0][M_MAX-1:0] exit_hc0
);

  localparam int unsigned BITS = 3;
  localparam int unsigned BIT_M = 2;
  localparam int unsigned BIT_C1 = 1;
  localparam int unsigned BIT_C0 = 0;

  typedef logic [BITS-1:0] decision_t;
  typedef decision_t [M_MAX-1:0][TB_DEPTH-1:0] rows_t;

  // Hold the decision rows, stage 0 newest
  rows_t decision;

  // Apply the updates of a clock in step order, each on the rows the previous one left
  for (genvar s = 0; s < STEPS; s++) begin : g_update
    rows_t rows_in;
    rows_t rows_out;

    if (s == 0) begin : g_registered
      assign rows_in = decision;
    end else begin : g_chained
      assign rows_in = g_update[s-1].rows_out;
    end

    for (genvar q = 0; q < M_MAX; q++) begin : g_state
      decision_t [TB_DEPTH-1:0] row0;
      decision_t [TB_DEPTH-1:0] row1;
      decision_t [1:0] label;
      decision_t label_differ;
      decision_t [TB_DEPTH-1:0] row_differ;

      // Select the predecessor rows for this trellis size
      assign row0 = rows_in[q>>1];

      always_comb begin
        row1 = rows_in[pred1(q, NU_MAX)];
        for (int memory = 1; memory < NU_MAX; memory++) begin
          if (pred1_moves(q, memory) && nu == NU_W'(memory)) begin
            row1 = rows_in[pred1(q, memory)];
          end
        end
      end

      // Compare the two incoming paths
      always_comb begin
        for (int j = 0; j < 2; j++) begin
          label[j] = {lab_m[q][j], lab_c[q][j]};
        end
        label_differ  = label[0] ^ label[1];
        row_differ[0] = label_differ;
        for (int k = 1; k < TB_DEPTH; k++) begin
          row_differ[k] = row0[k-1] ^ row1[k-1];
        end
        for (int k = 0; k < TB_DEPTH; k++) begin
          differ_r0[s][q][k] = (mode == MODE_OUTER) ? row_differ[k][BIT_C0] : row_differ[k][BIT_M];
          differ_r1[s][q][k] = row_differ[k][BIT_C1];
        end
      end

      // Shift the survivor row in
      always_comb begin
        rows_out[q] = rows_in[q];
        if (xchg_valid[s]) begin
          rows_out[q][0] = label[xchg_win[s][q]];
          for (int k = 1; k < TB_DEPTH; k++) begin
            rows_out[q][k] = xchg_win[s][q] ? row1[k-1] : row0[k-1];
          end
        end
      end
    end
  end

  // Rows are not cleared at a window start, because a stage that holds no step of the window is
  // never delivered and never feeds a stage that does.
  always_ff @(posedge clk) begin
    if (|xchg_valid) begin
      decision <= g_update[STEPS-1].rows_out;
    end
  end

  // Register the oldest stage as each update but the last leaves it. The first step of a full
  // clock is read from the exchange as its own update left it, one clock later.
  for (genvar s = 0; s < STEPS; s++) begin : g_exit
    decision_t [M_MAX-1:0] column;

    if (s == STEPS - 1) begin : g_last
      for (genvar q = 0; q < M_MAX; q++) begin : g_state
        assign column[q] = decision[q][TB_DEPTH-1];
      end
    end else begin : g_earlier
      always_ff @(posedge clk) begin
        if (xchg_valid[s]) begin
          for (int q = 0; q < M_MAX; q++) begin
            column[q] <= g_update[s].rows_out[q][TB_DEPTH-1];
          end
        end
      end
    end

    for (genvar q = 0; q < M_MAX; q++) begin : g_bit
      assign exit_hm[s][q]  = column[q][BIT_M];
      assign exit_hc1[s][q] = column[q][BIT_C1];
      assign exit_hc0[s][q] = column[q][BIT_C0];
    end
  end

endmodule
