// Marker correlator

module rsc_sync_corr
  import rsc_pkg::*;
(
    input  logic                          clk,
    input  logic                          step,
    input  logic        [ MARKER_LEN-1:0] marker,
    input  sym_t        [ MARKER_LEN-1:0] window,
    output logic signed [SYNC_CORR_W-1:0] corr
);

  localparam int unsigned RADIX = 4;
  localparam int unsigned GROUPS1 = MARKER_LEN / RADIX;
  localparam int unsigned GROUPS2 = GROUPS1 / RADIX;
  localparam int unsigned SUM1_W = CH_SYM_W + 2;
  localparam int unsigned SUM2_W = SUM1_W + 2;

  logic signed [SUM1_W-1:0] sum1_d[GROUPS1];
  logic signed [SUM1_W-1:0] sum1_q[GROUPS1];
  logic signed [SUM2_W-1:0] sum2_d[GROUPS2];
  logic signed [SUM2_W-1:0] sum2_q[GROUPS2];
  logic signed [SYNC_CORR_W-1:0] sum3_d;

  // Negate the symbols under marker ones, sum groups of four
  always_comb begin
    for (int g = 0; g < GROUPS1; g++) begin
      sum1_d[g] = '0;
      for (int k = 0; k < RADIX; k++) begin
        if (marker[g*RADIX+k]) begin
          sum1_d[g] = sum1_d[g] - SUM1_W'(window[g*RADIX+k]);
        end else begin
          sum1_d[g] = sum1_d[g] + SUM1_W'(window[g*RADIX+k]);
        end
      end
    end
  end

  // Sum the second level
  always_comb begin
    for (int g = 0; g < GROUPS2; g++) begin
      sum2_d[g] = '0;
      for (int k = 0; k < RADIX; k++) begin
        sum2_d[g] = sum2_d[g] + SUM2_W'(sum1_q[g*RADIX+k]);
      end
    end
  end

  // Sum the last level
  always_comb begin
    sum3_d = '0;
    for (int k = 0; k < GROUPS2; k++) begin
      sum3_d = sum3_d + SYNC_CORR_W'(sum2_q[k]);
    end
  end

  // Advance the tree with the symbol stream
  always_ff @(posedge clk) begin
    if (step) begin
      sum1_q <= sum1_d;
      sum2_q <= sum2_d;
      corr   <= sum3_d;
    end
  end

endmodule
