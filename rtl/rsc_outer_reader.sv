// Outer half reader of E_i2o

module rsc_outer_reader
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned WORD_W = EXT_OFF_W - 1,
    localparam int unsigned SHIFT_W = 5,
    localparam int unsigned VALUES = 2 * STEPS,
    localparam int unsigned VALUE_W = $clog2(VALUES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Half control
    input logic                      start,
    input logic                      kill,
    input logic        [    W_W-1:0] w,
    input logic signed [SHIFT_W-1:0] start_shift,
    input logic        [    W_W-1:0] start_offset,
    input logic        [      S-1:0] lane_ready,

    // E_i2o reads, one word per port, port A first
    output logic [STEPS-1:0][     S-1:0]                 i2o_req,
    output logic [STEPS-1:0][WORD_W-1:0]                 i2o_addr,
    input  logic [STEPS-1:0][     S-1:0][EXT_PAIR_W-1:0] i2o_rdata,
    input  logic [STEPS-1:0][     S-1:0][           1:0] i2o_parity_err,

    // Values to the lane gearboxes, in order
    output logic [     S-1:0][VALUE_W-1:0] reserve,
    output logic [     S-1:0][VALUE_W-1:0] push_count,
    output llr_t [     S-1:0][ VALUES-1:0] push_value,
    output logic                           push_owned,
    output logic [VALUES-1:0]              push_final,
    output logic                           read_failed,
    output logic                           data_done,

    // Parity errors
    output logic                     parity_err,
    output mem_id_e                  parity_mem,
    output logic    [AXI_ADDR_W-1:0] parity_addr
);

  localparam int unsigned REACH = 2 * TB_DEPTH;
  localparam int unsigned LEFT_W = W_W + 1;

  // Read position, local index = offset + shift * W
  logic run;
  logic issue;
  logic signed [SHIFT_W-1:0] shift;
  logic [W_W-1:0] offset;
  logic [LEFT_W-1:0] left;
  logic [LEFT_W-1:0] row_left;
  logic [VALUE_W-1:0] span;
  logic [VALUE_W-1:0] covered;
  logic [VALUE_W-1:0] count;
  logic [S-1:0] lane_in;
  logic [S-1:0][LANE_W-1:0] lane_bank;

  // Issue up to two values a word while every lane has room, never past the end of the bank
  assign issue    = run && !kill && &lane_ready;
  assign span     = VALUE_W'(VALUES) - VALUE_W'(offset[0]);
  assign row_left = LEFT_W'(w) - LEFT_W'(offset);
  assign covered  = (row_left < LEFT_W'(span)) ? VALUE_W'(row_left) : span;
  assign count    = (left < LEFT_W'(covered)) ? VALUE_W'(left) : covered;

  // Find the segment of each lane
  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic signed [SHIFT_W:0] segment;
      segment      = (SHIFT_W + 1)'(t) + (SHIFT_W + 1)'(shift);
      lane_in[t]   = segment >= 0 && segment < (SHIFT_W + 1)'(S);
      lane_bank[t] = LANE_W'(segment);
    end
  end

  // Step through the row of each bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run    <= 1'b0;
      shift  <= '0;
      offset <= '0;
      left   <= '0;
    end else if (kill) begin
      run <= 1'b0;
    end else if (start) begin
      run    <= 1'b1;
      shift  <= start_shift;
      offset <= start_offset;
      left   <= LEFT_W'(w) + LEFT_W'(2 * REACH);
    end else if (issue) begin
      left <= left - LEFT_W'(covered);
      if (left <= LEFT_W'(covered)) begin
        run <= 1'b0;
      end
      if (LEFT_W'(covered) == row_left) begin
        offset <= '0;
        shift  <= shift + 1'b1;
      end else begin
        offset <= offset + W_W'(covered);
      end
    end
  end

  // Read the words of the current segment row, the next word on port B
  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      i2o_addr[p] = WORD_W'(offset >> 1) + WORD_W'(p);
      for (int b = 0; b < S; b++) begin
        i2o_req[p][b] = 1'b0;
        for (int t = 0; t < S; t++) begin
          if (issue && lane_in[t] && lane_bank[t] == LANE_W'(b) &&
              32'(count) + 32'(offset[0]) > 32'(2 * p)) begin
            i2o_req[p][b] = 1'b1;
          end
        end
      end
    end
    for (int t = 0; t < S; t++) begin
      reserve[t] = (issue && lane_in[t]) ? count : '0;
    end
  end

  // Hold the word layout for the read latency
  typedef struct packed {
    logic [S-1:0][VALUE_W-1:0] count;
    logic [STEPS-1:0][S-1:0]   req;
    logic                      busy;
    logic                      odd;
    logic                      owned;
    logic [VALUES-1:0]         final_value;
    logic [LANE_W-1:0]         shift;
    logic [W_W-1:0]            offset;
  } read_stage_t;

  read_stage_t issued;
  read_stage_t [1:0] stage;
  logic [VALUES-1:0] final_value;

  always_comb begin
    for (int v = 0; v < VALUES; v++) begin
      final_value[v] = shift == '0 && v < 32'(count) && offset + W_W'(v) == w - 1'b1;
    end
  end

  assign issued = '{
          count: reserve,
          req: i2o_req,
          busy: issue,
          odd: offset[0],
          owned: shift == '0,
          final_value: final_value,
          shift: LANE_W'(shift),
          offset: offset
      };

  // Shift the read stages, the second one waiting while the array registers its data
  always_ff @(posedge clk) begin
    stage <= {stage[0], issued};
    // Clear only the flags
    if (!rst_n || kill) begin
      for (int i = 0; i < 2; i++) begin
        stage[i].count <= '0;
        stage[i].req   <= '0;
        stage[i].busy  <= 1'b0;
      end
    end
  end

  assign data_done  = !run && !stage[0].busy && !stage[1].busy;

  // Hand each lane its values
  assign push_count = stage[1].count;
  assign push_owned = stage[1].owned;
  assign push_final = stage[1].final_value;

  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic [LANE_W-1:0] source;
      logic [STEPS-1:0][EXT_PAIR_W-1:0] words;
      source = LANE_W'(t) + stage[1].shift;
      for (int p = 0; p < STEPS; p++) begin
        words[p] = i2o_rdata[p][source];
      end
      for (int v = 0; v < VALUES; v++) begin
        push_value[t][v] = (stage[1].odd && v == VALUES - 1) ? llr_t'(0) :
            words[(v+32'(stage[1].odd))/2][((v+32'(stage[1].odd))%2)*LLR_W+:LLR_W];
      end
    end
  end

  // Check parity of the halves in use
  logic [STEPS-1:0][S-1:0] bad;
  logic [VALUE_W-1:0] used_count;

  always_comb begin
    used_count = '0;
    for (int t = 0; t < S; t++) begin
      used_count = used_count | stage[1].count[t];
    end
    for (int p = 0; p < STEPS; p++) begin
      for (int b = 0; b < S; b++) begin
        bad[p][b] = 1'b0;
        for (int h = 0; h < 2; h++) begin
          if (stage[1].req[p][b] && i2o_parity_err[p][b][h] && 2 * p + h >= 32'(stage[1].odd) &&
              2 * p + h < 32'(stage[1].odd) + 32'(used_count)) begin
            bad[p][b] = 1'b1;
          end
        end
      end
    end
  end

  assign read_failed = |bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_err <= 1'b0;
    end else begin
      parity_err <= read_failed;
    end
  end

  // Report the lowest bank in error, its port A word ahead of its port B word
  assign parity_mem = MEM_EXT_I2O;

  always_ff @(posedge clk) begin
    parity_addr <= '0;
    for (int b = S - 1; b >= 0; b--) begin
      for (int p = STEPS - 1; p >= 0; p--) begin
        if (bad[p][b]) begin
          parity_addr <= (AXI_ADDR_W'(b) << PAR_WORD_W) |
              AXI_ADDR_W'(stage[1].offset[W_W-1:1] + (W_W - 1)'(p));
        end
      end
    end
  end

endmodule
