// Path metric minimum tree

module rsc_min_tree
  import rsc_pkg::*;
(
    input pm_t [M_MAX-1:0] metric,
    input logic [M_MAX-1:0] active,
    output pm_t minimum,
    output state_t index
);

  localparam int unsigned LEVELS = $clog2(M_MAX);

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = M_MAX >> level;

    pm_t [NODES-1:0] value;
    state_t [NODES-1:0] position;

    if (level == 0) begin : g_leaf
      // Mask states outside the trellis
      for (genvar q = 0; q < NODES; q++) begin : g_state
        assign value[q] = active[q] ? metric[q] : pm_t'(PM_MAX);
        assign position[q] = state_t'(q);
      end
    end else begin : g_node
      // Keep the lower index unless the upper one is strictly smaller
      for (genvar node = 0; node < NODES; node++) begin : g_pair
        logic take_upper;

        assign take_upper = g_level[level-1].value[2*node+1] < g_level[level-1].value[2*node];
        assign value[node] = take_upper ? g_level[level-1].value[2*node+1]
                                        : g_level[level-1].value[2*node];
        assign position[node] = take_upper ? g_level[level-1].position[2*node+1]
                                           : g_level[level-1].position[2*node];
      end
    end
  end

  assign minimum = g_level[LEVELS].value[0];
  assign index   = g_level[LEVELS].position[0];

endmodule
