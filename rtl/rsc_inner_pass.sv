// Segment boundary states and correction pass

module rsc_inner_pass
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned WORD_W = EXT_OFF_W - 1
) (
    input logic clk,
    input logic rst_n,

    // Half control
    input  logic          load,
    input  logic          start,
    input  logic          kill,
    input  trellis_t      trellis,
    input  slot_derived_t der,
    output logic          done,

    // Owned input decisions of the half, in step order per lane
    input logic [S-1:0][STEPS-1:0] own_valid,
    input logic [S-1:0][STEPS-1:0] own_hard_m,

    // Inner-order extrinsics from E_o2i, one port per step
    output logic [STEPS-1:0][     S-1:0]                 o2i_req,
    output logic [STEPS-1:0][WORD_W-1:0]                 o2i_addr,
    input  logic [STEPS-1:0][     S-1:0][EXT_PAIR_W-1:0] o2i_rdata,
    input  logic [STEPS-1:0][     S-1:0][           1:0] o2i_parity_err,

    // Corrected extrinsics to E_i2o
    output logic [STEPS-1:0][S-1:0]                 i2o_req,
    output logic [STEPS-1:0][S-1:0][    WORD_W-1:0] i2o_addr,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wdata,
    output logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wmask,

    // Parity errors
    output logic                     parity_err,
    output mem_id_e                  parity_mem,
    output logic    [AXI_ADDR_W-1:0] parity_addr
);

  localparam int unsigned WARMUP_CLOCKS = TB_DEPTH / STEPS;
  localparam int unsigned WARMUP_W = $clog2(WARMUP_CLOCKS + 1);

  typedef logic [STATE_W-1:0] column_t;

  logic [STATE_W-1:0] state_mask;

  assign state_mask = STATE_W'((M_MAX'(1) << trellis.nu) - 1'b1);

  // Follow the zero-output edge leaving a state, returning its end state and input bit
  function automatic logic [STATE_W:0] zero_step(input logic [STATE_W-1:0] from);
    logic [STATE_W-1:0] next;
    logic msb;
    logic s;
    msb  = from[trellis.nu-1];
    next = (from << 1) & state_mask;
    s    = trellis.lab_c[next][msb][0];
    next = next | STATE_W'(s);
    return {trellis.lab_m[next][msb], next};
  endfunction

  // Follow the edge leaving a state with the given input bit
  function automatic logic [STATE_W-1:0] input_step(input logic [STATE_W-1:0] from, input logic m);
    logic [STATE_W-1:0] next;
    logic msb;
    msb  = from[trellis.nu-1];
    next = (from << 1) & state_mask;
    return next | STATE_W'(trellis.lab_m[next][msb] != m);
  endfunction

  // W-step zero-output map applied to a state, one column per state bit
  column_t [NU_MAX-1:0] phi;

  function automatic logic [STATE_W-1:0] phi_apply(input logic [STATE_W-1:0] x);
    logic [STATE_W-1:0] result;
    result = '0;
    for (int k = 0; k < NU_MAX; k++) begin
      if (x[k]) result ^= phi[k];
    end
    return result;
  endfunction

  // Walk the unit states along zero-output edges for W steps while the half runs
  logic [W_W-1:0] phi_count;
  logic [W_W-1:0] phi_count_next;
  column_t [NU_MAX-1:0] phi_next;
  logic phi_ready;

  assign phi_ready = phi_count == der.w;

  always_comb begin
    phi_next = phi;
    phi_count_next = phi_count;
    for (int k = 0; k < STEPS; k++) begin
      if (phi_count_next != der.w) begin
        for (int c = 0; c < NU_MAX; c++) begin
          phi_next[c] = zero_step(phi_next[c]) [STATE_W-1:0];
        end
        phi_count_next = phi_count_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phi       <= '0;
      phi_count <= '0;
    end else if (load) begin
      for (int k = 0; k < NU_MAX; k++) begin
        phi[k] <= column_t'(1 << k) & state_mask;
      end
      phi_count <= '0;
    end else if (!phi_ready) begin
      phi       <= phi_next;
      phi_count <= phi_count_next;
    end
  end

  // Encode each lane's decided inputs from state 0
  logic [S-1:0][STATE_W-1:0] end_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_state <= '0;
    end else if (load) begin
      end_state <= '0;
    end else begin
      for (int t = 0; t < S; t++) begin
        logic [STATE_W-1:0] state;
        state = end_state[t];
        for (int r = 0; r < STEPS; r++) begin
          if (own_valid[t][r]) state = input_step(state, own_hard_m[t][r]);
        end
        end_state[t] <= state;
      end
    end
  end

  // Chain the boundary states, x(t) = e(t - 1) ^ phi(x(t - 1))
  logic [S-1:0][STATE_W-1:0] boundary;
  logic [S-1:0][STATE_W-1:0] walk_state;
  logic [S-1:0][STEPS:0][STATE_W-1:0] walk_ahead;
  logic [S-1:0][STEPS-1:0] walk_flip;
  logic pass_run;
  logic pass_go;

  always_comb begin
    logic [STATE_W-1:0] state;
    state = '0;
    boundary[0] = '0;
    for (int t = 1; t < S; t++) begin
      state = end_state[t-1] ^ phi_apply(state);
      boundary[t] = state;
    end
  end

  // Start the pass in the clock after the window phase. The window phase takes at least W steps,
  // so the W-step map is always complete by then.
  assign pass_go = start && !kill;

  // Follow the zero-output walk over the steps of a clock, taking the input bit of each edge
  always_comb begin
    for (int t = 0; t < S; t++) begin
      walk_ahead[t][0] = walk_state[t];
      for (int k = 0; k < STEPS; k++) begin
        logic [STATE_W:0] edge_taken;
        edge_taken         = zero_step(walk_ahead[t][k]);
        walk_ahead[t][k+1] = edge_taken[STATE_W-1:0];
        walk_flip[t][k]    = edge_taken[STATE_W];
      end
    end
  end

  // Take the boundaries, then step the zero-output walk of each lane with the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state <= '0;
    end else if (pass_go) begin
      walk_state <= boundary;
    end else if (pass_run) begin
      for (int t = 0; t < S; t++) begin
        walk_state[t] <= walk_ahead[t][STEPS];
      end
    end
  end

  // Advance a second interleaver generator to the first owned position while the half warms up
  logic [WARMUP_W-1:0] warm_count;
  logic qpp_advance;
  logic qpp_active;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] qpp_bank;
  logic [STEPS-1:0][W_W-1:0] qpp_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_count <= '0;
    end else if (load) begin
      warm_count <= WARMUP_W'(WARMUP_CLOCKS);
    end else if (warm_count != '0) begin
      warm_count <= warm_count - 1'b1;
    end
  end

  assign qpp_advance = (warm_count != '0 && !load) || pass_run;

  rsc_qpp_gen #(
      .S    (S),
      .STEPS(STEPS)
  ) u_qpp (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (load),
      .advance         (qpp_advance),
      .w               (der.w),
      .start_bank_pi   (der.qpp_bank_pi),
      .start_off_pi    (der.qpp_off_pi),
      .start_bank_delta(der.qpp_bank_delta),
      .start_off_delta (der.qpp_off_delta),
      .bank_dd         (der.qpp_bank_dd),
      .off_dd          (der.qpp_off_dd),
      .active          (qpp_active),
      .bank            (qpp_bank),
      .offset          (qpp_offset)
  );

  // Read every bank at local offsets 0 to W-1, the first step of a clock on port A
  logic [W_W-1:0] position;
  logic [STEPS-1:0][W_W-1:0] step_position;
  logic [STEPS-1:0] step_run;
  logic last_position;

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      step_position[k] = position + W_W'(k);
      step_run[k]      = pass_run && step_position[k] < der.w;
    end
  end

  assign last_position = {1'b0, position} + (W_W + 1)'(STEPS) >= {1'b0, der.w};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_run <= 1'b0;
      position <= '0;
    end else if (kill) begin
      pass_run <= 1'b0;
    end else if (pass_go) begin
      pass_run <= 1'b1;
      position <= '0;
    end else if (pass_run) begin
      position <= position + W_W'(STEPS);
      if (last_position) pass_run <= 1'b0;
    end
  end

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      o2i_req[k]  = step_run[k] ? '1 : '0;
      o2i_addr[k] = WORD_W'(step_position[k] >> 1);
    end
  end

  // Take the read data as the array registers it, then select and negate
  logic [STEPS-1:0] read_valid;
  logic read_last;
  logic [STEPS-1:0] read_odd;
  logic [STEPS-1:0][WORD_W-1:0] read_word;
  logic [STEPS-1:0][S-1:0] read_flip;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] read_bank;
  logic [STEPS-1:0][W_W-1:0] read_offset;
  logic [STEPS-1:0] data_valid;
  logic data_last;
  logic [STEPS-1:0] data_odd;
  logic [STEPS-1:0][WORD_W-1:0] data_word;
  logic [STEPS-1:0][S-1:0] data_flip;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] data_bank;
  logic [STEPS-1:0][W_W-1:0] data_offset;
  logic [STEPS-1:0][S-1:0] o2i_bad;
  logic [STEPS-1:0] write_valid;
  logic write_last;
  llr_t [STEPS-1:0][S-1:0] write_value;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] write_bank;
  logic [STEPS-1:0][W_W-1:0] write_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid  <= '0;
      read_last   <= 1'b0;
      data_valid  <= '0;
      data_last   <= 1'b0;
      write_valid <= '0;
      write_last  <= 1'b0;
    end else begin
      read_valid  <= kill ? '0 : step_run;
      read_last   <= pass_run && !kill && last_position;
      data_valid  <= kill ? '0 : read_valid;
      data_last   <= read_last && !kill;
      // Drop every lane's write of a failing read, because the lanes write together
      write_valid <= (kill || o2i_bad != '0) ? '0 : data_valid;
      write_last  <= data_last && !kill;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < STEPS; k++) begin
      read_odd[k]    <= step_position[k][0];
      read_word[k]   <= WORD_W'(step_position[k] >> 1);
      read_bank[k]   <= qpp_bank[k];
      read_offset[k] <= qpp_offset[k];
      for (int t = 0; t < S; t++) begin
        read_flip[k][t] <= walk_flip[t][k];
      end
    end
    data_odd    <= read_odd;
    data_word   <= read_word;
    data_flip   <= read_flip;
    data_bank   <= read_bank;
    data_offset <= read_offset;
    for (int k = 0; k < STEPS; k++) begin
      for (int t = 0; t < S; t++) begin
        llr_t value;
        value = data_odd[k] ? o2i_rdata[k][t][EXT_PAIR_W-1-:LLR_W] : o2i_rdata[k][t][LLR_W-1:0];
        write_value[k][t] <= data_flip[k][t] ? -value : value;
      end
    end
    write_bank   <= data_bank;
    write_offset <= data_offset;
  end

  // Write each lane to the bank of its interleaved position, through the port of its step
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      for (int b = 0; b < S; b++) begin
        i2o_req[k][b] = 1'b0;
        i2o_addr[k][b] = WORD_W'(write_offset[k] >> 1);
        i2o_wdata[k][b] = '0;
        i2o_wmask[k][b] = write_offset[k][0] ? {{LLR_W{1'b1}}, {LLR_W{1'b0}}} :
            {{LLR_W{1'b0}}, {LLR_W{1'b1}}};
        for (int t = 0; t < S; t++) begin
          if (write_valid[k] && write_bank[k][t] == LANE_W'(b)) begin
            i2o_req[k][b]   = 1'b1;
            i2o_wdata[k][b] = {write_value[k][t], write_value[k][t]};
          end
        end
      end
    end
  end

  // Finish with the last write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= write_valid[0] && write_last && !kill;
    end
  end

  // Check parity of every word read
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      for (int b = 0; b < S; b++) begin
        o2i_bad[k][b] = data_valid[k] && o2i_parity_err[k][b][data_odd[k]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_err <= 1'b0;
    end else begin
      parity_err <= |o2i_bad && !kill;
    end
  end

  // Report the lowest bank in error, then the earlier step
  always_ff @(posedge clk) begin
    parity_mem  <= MEM_EXT_O2I;
    parity_addr <= '0;
    for (int b = S - 1; b >= 0; b--) begin
      for (int k = STEPS - 1; k >= 0; k--) begin
        if (o2i_bad[k][b]) begin
          parity_addr <= (AXI_ADDR_W'(b) << PAR_WORD_W) | AXI_ADDR_W'(data_word[k]);
        end
      end
    end
  end

  // Inputs used only in part
  logic unused;
  assign unused = ^{der, qpp_active, trellis};

endmodule
