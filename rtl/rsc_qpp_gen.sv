// QPP interleaver address generator

module rsc_qpp_gen
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      load,
    input  logic                                      advance,
    input  logic [   W_W-1:0]                         w,
    input  logic [ S_MAX-1:0][BANK_W-1:0]             start_bank_pi,
    input  logic [   W_W-1:0]                         start_off_pi,
    input  logic [ S_MAX-1:0][BANK_W-1:0]             start_bank_delta,
    input  logic [   W_W-1:0]                         start_off_delta,
    input  logic [BANK_W-1:0]                         bank_dd,
    input  logic [   W_W-1:0]                         off_dd,
    output logic                                      active,
    output logic [ STEPS-1:0][     S-1:0][LANE_W-1:0] bank,
    output logic [ STEPS-1:0][   W_W-1:0]             offset
);

  // Each step of a clock runs its own recurrence with a stride of STEPS positions, so an advance
  // is one add and one compare per step as at one step. The values loaded are sums of up to TERMS
  // offsets below W.
  localparam int unsigned TERMS = STEPS * STEPS + STEPS - 1;
  localparam int unsigned SUM_W = W_W + $clog2(TERMS + 1);
  localparam int unsigned CARRY_W = $clog2(TERMS + 1);

  typedef logic [SUM_W-1:0] sum_t;

  // Reduce an offset sum below W, returning the bank carry above the offset
  function automatic logic [CARRY_W+W_W-1:0] reduce(input sum_t sum, input logic [W_W-1:0] limit);
    logic [CARRY_W-1:0] carry;
    logic [W_W-1:0] rest;
    carry = '0;
    rest  = W_W'(sum);
    for (int unsigned m = 1; m < TERMS; m++) begin
      if (sum >= sum_t'(m) * sum_t'(limit)) begin
        carry = CARRY_W'(m);
        rest  = W_W'(sum - sum_t'(m) * sum_t'(limit));
      end
    end
    return {carry, rest};
  endfunction

  // Multiples of dd in pi(x + k) - pi(x) - k delta(x), and in the stride of step k
  function automatic int unsigned start_dd(int unsigned k);
    return (k * k - k) / 2;
  endfunction

  function automatic int unsigned stride_dd(int unsigned k);
    return STEPS * k + (STEPS * STEPS - STEPS) / 2;
  endfunction

  // Derive the start values of every step, their strides and the stride growth
  logic [STEPS-1:0][W_W-1:0] load_offset;
  logic [STEPS-1:0][W_W-1:0] load_stride_offset;
  logic [STEPS-1:0][CARRY_W-1:0] load_carry;
  logic [STEPS-1:0][CARRY_W-1:0] load_stride_carry;
  logic [W_W-1:0] load_growth_offset;
  logic [CARRY_W-1:0] load_growth_carry;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] load_bank;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] load_stride_bank;
  logic [LANE_W-1:0] load_growth_bank;

  always_comb begin
    for (int unsigned k = 0; k < STEPS; k++) begin
      sum_t start_sum;
      sum_t stride_sum;
      start_sum = sum_t'(start_off_pi) + sum_t'(k) * sum_t'(start_off_delta) +
          sum_t'(start_dd(k)) * sum_t'(off_dd);
      stride_sum = sum_t'(STEPS) * sum_t'(start_off_delta) + sum_t'(stride_dd(k)) * sum_t'(off_dd);
      {load_carry[k], load_offset[k]} = reduce(start_sum, w);
      {load_stride_carry[k], load_stride_offset[k]} = reduce(stride_sum, w);
      for (int unsigned t = 0; t < S; t++) begin
        load_bank[k][t] = LANE_W'(start_bank_pi[t]) + LANE_W'(k) * LANE_W'(start_bank_delta[t]) +
            LANE_W'(start_dd(k)) * LANE_W'(bank_dd) + LANE_W'(load_carry[k]);
        load_stride_bank[k][t] = LANE_W'(STEPS) * LANE_W'(start_bank_delta[t]) +
            LANE_W'(stride_dd(k)) * LANE_W'(bank_dd) + LANE_W'(load_stride_carry[k]);
      end
    end
    {load_growth_carry, load_growth_offset} = reduce(sum_t'(STEPS * STEPS) * sum_t'(off_dd), w);
    load_growth_bank = LANE_W'(STEPS * STEPS) * LANE_W'(bank_dd) + LANE_W'(load_growth_carry);
  end

  // Add offsets, one compare against W gives the bank carry
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] stride_bank;
  logic [STEPS-1:0][W_W-1:0] stride_offset;
  logic [LANE_W-1:0] growth_bank;
  logic [W_W-1:0] growth_offset;
  logic [STEPS-1:0] pi_carry;
  logic [STEPS-1:0] stride_carry;
  logic [STEPS-1:0][W_W-1:0] pi_next;
  logic [STEPS-1:0][W_W-1:0] stride_next;

  always_comb begin
    for (int unsigned k = 0; k < STEPS; k++) begin
      logic [W_W:0] pi_sum;
      logic [W_W:0] stride_sum;
      pi_sum          = {1'b0, offset[k]} + {1'b0, stride_offset[k]};
      stride_sum      = {1'b0, stride_offset[k]} + {1'b0, growth_offset};
      pi_carry[k]     = pi_sum >= {1'b0, w};
      stride_carry[k] = stride_sum >= {1'b0, w};
      pi_next[k]      = pi_carry[k] ? W_W'(pi_sum - {1'b0, w}) : W_W'(pi_sum);
      stride_next[k]  = stride_carry[k] ? W_W'(stride_sum - {1'b0, w}) : W_W'(stride_sum);
    end
  end

  // Step every lane, banks wrap modulo S
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active        <= 1'b0;
      offset        <= '0;
      stride_offset <= '0;
      growth_offset <= '0;
      bank          <= '0;
      stride_bank   <= '0;
      growth_bank   <= '0;
    end else if (load) begin
      active        <= 1'b1;
      offset        <= load_offset;
      stride_offset <= load_stride_offset;
      growth_offset <= load_growth_offset;
      growth_bank   <= load_growth_bank;
      bank          <= load_bank;
      stride_bank   <= load_stride_bank;
    end else if (advance) begin
      offset        <= pi_next;
      stride_offset <= stride_next;
      for (int unsigned k = 0; k < STEPS; k++) begin
        for (int unsigned t = 0; t < S; t++) begin
          bank[k][t]        <= bank[k][t] + stride_bank[k][t] + LANE_W'(pi_carry[k]);
          stride_bank[k][t] <= stride_bank[k][t] + growth_bank + LANE_W'(stride_carry[k]);
        end
      end
    end
  end

  // Lanes above S and bank bits above LANE_W are not used by the small build
  logic unused_start;

  assign unused_start = ^{start_bank_pi, start_bank_delta, bank_dd};

endmodule
