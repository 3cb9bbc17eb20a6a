// Max-log-MAP LLR stage checker

module rsc_map_llr_chk
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [4:0] stage_valid,
    input logic [M_MAX-1:0][1:0][MAP_SUM_W-1:0] edge_sum,
    input logic [M_MAX-1:0][1:0] edge_counted,
    input logic [M_MAX-1:0][1:0][2:0] edge_bits,
    input logic [5:0][MAP_SUM_W-1:0] minimum
);

  localparam int unsigned TREES = 6;
  localparam int unsigned STAGE_SUM = 1;
  localparam int unsigned STAGE_SPLIT = 2;

  typedef logic [MAP_SUM_W-1:0] sum_t;

  // Take each minimum over the counted edges alone
  sum_t [TREES-1:0] counted_minimum;
  sum_t [TREES-1:0] expected_minimum;

  always_comb begin
    for (int tree = 0; tree < TREES; tree++) begin
      counted_minimum[tree] = sum_t'(MAP_SUM_MAX);
      for (int q = 0; q < M_MAX; q++) begin
        for (int j = 0; j < 2; j++) begin
          if (edge_counted[q][j] && edge_bits[q][j][tree/2] == 1'(tree % 2) &&
              edge_sum[q][j] < counted_minimum[tree]) begin
            counted_minimum[tree] = edge_sum[q][j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_SUM]) begin
      expected_minimum <= counted_minimum;
    end
  end

  // Check that no flagged edge wins a minimum
  for (genvar tree = 0; tree < TREES; tree++) begin : g_tree
    a_flagged_edge_loses :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[STAGE_SPLIT] |-> minimum[tree] == expected_minimum[tree])
    else
      $error(
          "minimum %0d of bit %0d value %0d is not that of the counted edges (%0d)",
          minimum[tree],
          tree / 2,
          tree % 2,
          expected_minimum[tree]
      );
  end

endmodule

bind rsc_map_llr rsc_map_llr_chk u_map_llr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .stage_valid (stage_valid),
    .edge_sum    (edge_sum),
    .edge_counted(edge_counted),
    .edge_bits   (edge_bits),
    .minimum     (minimum)
);
