// QPP interleaver address generator

module rsc_qpp_gen
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          load,
    input  logic                          advance,
    input  logic [   W_W-1:0]             w,
    input  logic [ S_MAX-1:0][BANK_W-1:0] start_bank_pi,
    input  logic [   W_W-1:0]             start_off_pi,
    input  logic [ S_MAX-1:0][BANK_W-1:0] start_bank_delta,
    input  logic [   W_W-1:0]             start_off_delta,
    input  logic [BANK_W-1:0]             bank_dd,
    input  logic [   W_W-1:0]             off_dd,
    output logic                          active,
    output logic [     S-1:0][LANE_W-1:0] bank,
    output logic [   W_W-1:0]             offset
);

  logic [S-1:0][LANE_W-1:0] delta_bank;
  logic [W_W-1:0] delta_offset;
  logic [W_W:0] pi_sum;
  logic [W_W:0] delta_sum;
  logic pi_carry;
  logic delta_carry;
  logic [W_W-1:0] pi_next;
  logic [W_W-1:0] delta_next;

  // Add offsets, one compare against W gives the bank carry
  assign pi_sum      = {1'b0, offset} + {1'b0, delta_offset};
  assign delta_sum   = {1'b0, delta_offset} + {1'b0, off_dd};
  assign pi_carry    = pi_sum >= {1'b0, w};
  assign delta_carry = delta_sum >= {1'b0, w};
  assign pi_next     = pi_carry ? W_W'(pi_sum - {1'b0, w}) : W_W'(pi_sum);
  assign delta_next  = delta_carry ? W_W'(delta_sum - {1'b0, w}) : W_W'(delta_sum);

  // Step every lane, banks wrap modulo S
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      offset       <= '0;
      delta_offset <= '0;
      bank         <= '0;
      delta_bank   <= '0;
    end else if (load) begin
      active       <= 1'b1;
      offset       <= start_off_pi;
      delta_offset <= start_off_delta;
      for (int t = 0; t < S; t++) begin
        bank[t]       <= LANE_W'(start_bank_pi[t]);
        delta_bank[t] <= LANE_W'(start_bank_delta[t]);
      end
    end else if (advance) begin
      offset       <= pi_next;
      delta_offset <= delta_next;
      for (int t = 0; t < S; t++) begin
        bank[t]       <= bank[t] + delta_bank[t] + LANE_W'(pi_carry);
        delta_bank[t] <= delta_bank[t] + LANE_W'(bank_dd) + LANE_W'(delta_carry);
      end
    end
  end

  // Lanes above S and bank bits above LANE_W are not used by the small build
  logic unused_start;

  assign unused_start = ^{start_bank_pi, start_bank_delta, bank_dd};

endmodule
