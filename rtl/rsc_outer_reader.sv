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

  assign issue      = run && !kill && &lane_ready;
  assign pair_start = !offset[0];
  assign pair_whole = pair_start && offset != w - 1'b1;
  assign covered    = pair_whole ? 2'd2 : 2'd1;
  assign count      = (left < LEFT_W'(covered)) ? 2'(left) : covered;

  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic signed [SHIFT_W:0] segment;
      segment      = (SHIFT_W + 1)'(t) + (SHIFT_W + 1)'(shift);
      lane_in[t]   = segment >= 0 && segment < (SHIFT_W + 1)'(S);
      lane_bank[t] = LANE_W'(segment);
    end
  end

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
  logic [S-1:0][1:0] s1_count;
  logic [S-1:0] s1_req;
  logic s1_busy;
  logic s1_odd;
  logic s1_owned;
  logic s1_final0;
  logic s1_final1;
  logic [LANE_W-1:0] s1_shift;
  logic [W_W-1:0] s1_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_count <= '0;
      s1_req   <= '0;
      s1_busy  <= 1'b0;
    end else begin
      s1_count <= kill ? '0 : reserve;
      s1_req   <= kill ? '0 : i2o_req;
      s1_busy  <= issue;
    end
  end

  always_ff @(posedge clk) begin
    s1_odd    <= offset[0];
    s1_owned  <= shift == '0;
    s1_final0 <= shift == '0 && offset == w - 1'b1;
    s1_final1 <= shift == '0 && count == 2'd2 && offset + 1'b1 == w - 1'b1;
    s1_shift  <= LANE_W'(shift);
    s1_offset <= offset;
  end

  // Wait the second clock, in which the array registers its read data
  logic [S-1:0][1:0] s2_count;
  logic [S-1:0] s2_req;
  logic s2_busy;
  logic s2_odd;
  logic s2_owned;
  logic s2_final0;
  logic s2_final1;
  logic [LANE_W-1:0] s2_shift;
  logic [W_W-1:0] s2_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_count <= '0;
      s2_req   <= '0;
      s2_busy  <= 1'b0;
    end else begin
      s2_count <= kill ? '0 : s1_count;
      s2_req   <= kill ? '0 : s1_req;
      s2_busy  <= s1_busy && !kill;
    end
  end

  always_ff @(posedge clk) begin
    s2_odd    <= s1_odd;
    s2_owned  <= s1_owned;
    s2_final0 <= s1_final0;
    s2_final1 <= s1_final1;
    s2_shift  <= s1_shift;
    s2_offset <= s1_offset;
  end

  assign data_done   = !run && !s1_busy && !s2_busy;

  // Hand each lane its values
  assign push_count  = s2_count;
  assign push_owned  = s2_owned;
  assign push_final0 = s2_final0;
  assign push_final1 = s2_final1;

  always_comb begin
    for (int t = 0; t < S; t++) begin
      logic [LANE_W-1:0] source;
      logic [EXT_PAIR_W-1:0] pair;
      source         = LANE_W'(t) + s2_shift;
      pair           = i2o_rdata[source];
      push_value0[t] = s2_odd ? pair[EXT_PAIR_W-1-:LLR_W] : pair[LLR_W-1:0];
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
      used_count = used_count | s2_count[t];
    end
    use_low  = !s2_odd;
    use_high = s2_odd || used_count == 2'd2;
    for (int b = 0; b < S; b++) begin
      bad[b] = s2_req[b] && ((use_low && i2o_parity_err[b][0]) ||
                             (use_high && i2o_parity_err[b][1]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_err <= 1'b0;
    end else begin
      parity_err <= |bad;
    end
  end

  assign parity_mem = MEM_EXT_I2O;

  always_ff @(posedge clk) begin
    parity_addr <= '0;
    for (int b = S - 1; b >= 0; b--) begin
      if (bad[b]) begin
        parity_addr <= (AXI_ADDR_W'(b) << PAR_WORD_W) | AXI_ADDR_W'(s2_offset >> 1);
      end
    end
  end

endmodule
