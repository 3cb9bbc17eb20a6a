// Hard-decision exchange unit

module rsc_htu
  import rsc_pkg::*;
(
    input logic clk,

    input siso_mode_e mode,
    input logic [NU_W-1:0] nu,
    input logic [M_MAX-1:0][1:0] lab_m,
    input logic [M_MAX-1:0][1:0][1:0] lab_c,

    input logic xchg_valid,
    input logic [M_MAX-1:0] xchg_win,

    output logic [M_MAX-1:0][TB_DEPTH-1:0] differ_r0,
    output logic [M_MAX-1:0][TB_DEPTH-1:0] differ_r1,

    output logic [M_MAX-1:0] exit_hm,
    output logic [M_MAX-1:0] exit_hc1,
    output logic [M_MAX-1:0] exit_hc0
);

  localparam int unsigned BITS = 3;
  localparam int unsigned BIT_M = 2;
  localparam int unsigned BIT_C1 = 1;
  localparam int unsigned BIT_C0 = 0;

  typedef logic [BITS-1:0] decision_t;

  // Hold the decision rows, stage 0 newest
  decision_t [M_MAX-1:0][TB_DEPTH-1:0] decision;

  for (genvar q = 0; q < M_MAX; q++) begin : g_state
    decision_t [TB_DEPTH-1:0] row0;
    decision_t [TB_DEPTH-1:0] row1;
    decision_t [1:0] label;
    decision_t label_differ;
    decision_t [TB_DEPTH-1:0] row_differ;

    // Select the predecessor rows for this trellis size
    assign row0 = decision[q>>1];

    always_comb begin
      row1 = decision[pred1(q, NU_MAX)];
      for (int memory = 1; memory < NU_MAX; memory++) begin
        if (pred1_moves(q, memory) && nu == NU_W'(memory)) begin
          row1 = decision[pred1(q, memory)];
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
        differ_r0[q][k] = (mode == MODE_OUTER) ? row_differ[k][BIT_C0] : row_differ[k][BIT_M];
        differ_r1[q][k] = row_differ[k][BIT_C1];
      end
    end

    // Shift the survivor row in. Rows are not cleared at a window start, because a stage that
    // holds no step of the window is never delivered and never feeds a stage that does.
    always_ff @(posedge clk) begin
      if (xchg_valid) begin
        decision[q][0] <= label[xchg_win[q]];
        for (int k = 1; k < TB_DEPTH; k++) begin
          decision[q][k] <= xchg_win[q] ? row1[k-1] : row0[k-1];
        end
      end
    end

    assign exit_hm[q]  = decision[q][TB_DEPTH-1][BIT_M];
    assign exit_hc1[q] = decision[q][TB_DEPTH-1][BIT_C1];
    assign exit_hc0[q] = decision[q][TB_DEPTH-1][BIT_C0];
  end

endmodule
