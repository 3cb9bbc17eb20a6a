// Outer half reader of E_i2o

module rsc_outer_reader
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned WORD_W = EXT_OFF_W - 1,
    localparam int unsigned SHIFT_W = 5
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

    // E_i2o reads
    output logic [     S-1:0]                 i2o_req,
    output logic [WORD_W-1:0]                 i2o_addr,
    input  logic [     S-1:0][EXT_PAIR_W-1:0] i2o_rdata,
    input  logic [     S-1:0][           1:0] i2o_parity_err,

    // Values to the lane gearboxes
    output logic [S-1:0][1:0] reserve,
    output logic [S-1:0][1:0] push_count,
    output llr_t [S-1:0]      push_value0,
    output llr_t [S-1:0]      push_value1,
    output logic              push_owned,
    output logic              push_final0,
    output logic              push_final1,
    output logic              read_failed,
    output logic              data_done,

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
  logic pair_start;
  logic pair_whole;
  logic [1:0] covered;
  logic [1:0] count;
  logic [S-1:0] lane_in;
  logic [S-1:0][LANE_W-1:0] lane_bank;

  // Issue one or two values while every lane has room
  assign issue      = run && !kill && &lane_ready;
  assign pair_start = !offset[0];
  assign pair_whole = pair_start && offset != w - 1'b1;
  assign covered    = pair_whole ? 2'd2 : 2'd1;
  assign count      = (left < LEFT_W'(covered)) ? 2'(left) : covered;

  // Find the segment of each lane
  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic signed [SHIFT_W:0] segment;
      segment      = (SHIFT_W + 1)'(t) + (SHIFT_W + 1)'(shift);
      lane_in[t]   = segment >= 0 && segment < (SHIFT_W + 1)'(S);
      lane_bank[t] = LANE_W'(segment);
    end
  end

  // Step one word at a time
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
      if (offset + W_W'(covered) == w) begin
        offset <= '0;
        shift  <= shift + 1'b1;
      end else begin
        offset <= offset + W_W'(covered);
      end
    end
  end

  // Read one word of each bank in the current segment row
  assign i2o_addr = WORD_W'(offset >> 1);

  always_comb begin
    for (int b = 0; b < S; b++) begin
      i2o_req[b] = 1'b0;
      for (int t = 0; t < S; t++) begin
        if (issue && lane_in[t] && lane_bank[t] == LANE_W'(b)) begin
          i2o_req[b] = 1'b1;
        end
      end
    end
    for (int t = 0; t < S; t++) begin
      reserve[t] = (issue && lane_in[t]) ? count : 2'd0;
    end
  end

  // Hold the word layout for the read latency
  typedef struct packed {
    logic [S-1:0][1:0] count;
    logic [S-1:0]      req;
    logic              busy;
    logic              odd;
    logic              owned;
    logic              final0;
    logic              final1;
    logic [LANE_W-1:0] shift;
    logic [W_W-1:0]    offset;
  } read_stage_t;

  read_stage_t issued;
  read_stage_t [1:0] stage;

  assign issued = '{
          count: reserve,
          req: i2o_req,
          busy: issue,
          odd: offset[0],
          owned: shift == '0,
          final0: shift == '0 && offset == w - 1'b1,
          final1: shift == '0 && count == 2'd2 && offset + 1'b1 == w - 1'b1,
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

  assign data_done   = !run && !stage[0].busy && !stage[1].busy;

  // Hand each lane its values
  assign push_count  = stage[1].count;
  assign push_owned  = stage[1].owned;
  assign push_final0 = stage[1].final0;
  assign push_final1 = stage[1].final1;

  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic [LANE_W-1:0] source;
      logic [EXT_PAIR_W-1:0] pair;
      source         = LANE_W'(t) + stage[1].shift;
      pair           = i2o_rdata[source];
      push_value0[t] = stage[1].odd ? pair[EXT_PAIR_W-1-:LLR_W] : pair[LLR_W-1:0];
      push_value1[t] = pair[EXT_PAIR_W-1-:LLR_W];
    end
  end

  // Check parity of the halves in use
  logic [S-1:0] bad;
  logic use_low;
  logic use_high;
  logic [1:0] used_count;

  always_comb begin
    used_count = '0;
    for (int t = 0; t < S; t++) begin
      used_count = used_count | stage[1].count[t];
    end
    use_low  = !stage[1].odd;
    use_high = stage[1].odd || used_count == 2'd2;
    for (int b = 0; b < S; b++) begin
      bad[b] = stage[1].req[b] && ((use_low && i2o_parity_err[b][0]) ||
                                   (use_high && i2o_parity_err[b][1]));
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

  // Report the lowest bank in error
  assign parity_mem = MEM_EXT_I2O;

  always_ff @(posedge clk) begin
    parity_addr <= '0;
    for (int b = S - 1; b >= 0; b--) begin
      if (bad[b]) begin
        parity_addr <= (AXI_ADDR_W'(b) << PAR_WORD_W) | AXI_ADDR_W'(stage[1].offset >> 1);
      end
    end
  end

endmodule
