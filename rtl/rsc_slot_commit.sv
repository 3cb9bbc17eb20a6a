// Slot commit derivations

module rsc_slot_commit
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic          start,
    input  slot_cfg_t     cfg,
    output logic          busy,
    output logic          done,
    output slot_derived_t derived
);

  localparam int unsigned LOG2_S = $clog2(S);
  localparam int unsigned VALUE_W = N_W + 1;
  localparam int unsigned DIV_W = N_W;
  localparam int unsigned DIVISOR_W = 5;
  localparam int unsigned LANE_W = (LOG2_S > 0) ? LOG2_S : 1;
  localparam int unsigned MUL_COUNT_W = $clog2(N_W + 1);
  localparam int unsigned DIV_COUNT_W = $clog2(DIV_W + 1);
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned WARMUP_INNER = 32;
  localparam int unsigned WARMUP_OUTER = 64;

  typedef logic [VALUE_W-1:0] value_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PREP,
    ST_DIV_STEPS,
    ST_N,
    ST_LEGAL,
    ST_ENC,
    ST_LANE,
    ST_MUL_V,
    ST_ADD_U,
    ST_ADD_DELTA,
    ST_MUL_PI,
    ST_LOAD_PI,
    ST_BANK_PI,
    ST_BANK_DELTA,
    ST_DIV_READ,
    ST_FIND_READ,
    ST_DIV_OWN,
    ST_FIND_OWN,
    ST_NEXT,
    ST_BANK_DD,
    ST_DONE
  } state_e;

  state_e state;

  // Modular helpers, both operands below the modulus
  function automatic value_t add_mod(value_t a, value_t b, value_t modulus);
    value_t sum;
    sum = a + b;
    return (sum >= modulus) ? sum - modulus : sum;
  endfunction

  function automatic logic [1:0] popcount2(logic [1:0] bits);
    return {1'b0, bits[0]} + {1'b0, bits[1]};
  endfunction

  // Puncture pattern summary
  logic [PUNCT_P_MAX:0][COUNT_W-1:0] prefix_next;
  logic [PUNCT_P_MAX:0][COUNT_W-1:0] prefix;
  logic [COUNT_W-1:0] kappa;
  logic [PUNCT_P_MAX-1:0] step_empty_next;
  logic pattern_ok_next;
  logic pattern_ok;
  logic [5:0] crc_len_bits;

  // Count the kept bits ahead of each step
  always_comb begin
    logic [COUNT_W-1:0] running;
    running = '0;
    step_empty_next = '0;
    for (int p = 0; p <= PUNCT_P_MAX; p++) begin
      prefix_next[p] = running;
      if (p < int'(cfg.punct_period) && p < PUNCT_P_MAX) begin
        running = running + COUNT_W'(popcount2(cfg.punct_mask[2*p+:2]));
        step_empty_next[p] = (cfg.punct_mask[2*p+:2] == 2'b00);
      end
    end
  end

  // Decode the CRC length
  always_comb begin
    case (cfg.crc_len)
      CRC_16:  crc_len_bits = 6'd16;
      CRC_24:  crc_len_bits = 6'd24;
      CRC_32:  crc_len_bits = 6'd32;
      default: crc_len_bits = 6'd0;
    endcase
  end

  // Static legality, registered in ST_PREP
  logic period_ok;
  logic k_in_range;
  logic high_mask_clear;

  always_comb begin
    period_ok = (cfg.punct_period >= 4'd1) && (cfg.punct_period <= 4'(PUNCT_P_MAX));
    k_in_range = (cfg.k <= K_W'(K_MAX));
    high_mask_clear = ((32'(cfg.punct_mask) >> (2 * cfg.punct_period)) == 32'd0);
    pattern_ok_next = period_ok && high_mask_clear && (step_empty_next == '0)
        && (cfg.k >= K_W'(K_MIN)) && k_in_range && (cfg.k > K_W'(crc_len_bits))
        && (7'(5 * cfg.punct_period) <= 7'(4 * prefix_next[PUNCT_P_MAX]))
        && (cfg.scale <= SCALE_W'(SCALE_ONE)) && (cfg.algorithm <= ALG_MAX_LOG_MAP);
  end

  assign kappa = prefix[PUNCT_P_MAX];

  // The polynomial passes through the commit untouched
  logic unused_poly;

  assign unused_poly = ^cfg.crc_poly;

  // Restoring divider shared by the step and kept-bit divisions
  logic [DIV_W-1:0] div_quotient;
  logic [DIVISOR_W-1:0] div_remainder;
  logic [DIVISOR_W-1:0] div_divisor;
  logic [DIV_COUNT_W-1:0] div_count;
  logic [DIVISOR_W:0] div_trial;

  assign div_trial = {div_remainder, div_quotient[DIV_W-1]};

  // Shift-and-add modular multiplier, two clocks per multiplier bit
  value_t mul_acc;
  value_t mul_x;
  logic [N_W-1:0] mul_y;
  logic [MUL_COUNT_W-1:0] mul_count;
  logic mul_add_phase;
  logic mul_last;

  assign mul_last = mul_add_phase && (mul_count == MUL_COUNT_W'(N_W - 1));

  // Working values
  value_t n_value;
  value_t w_value;
  value_t lane_base;
  logic [N_W-1:0] lane_pos;
  value_t u_value;
  value_t delta_value;
  value_t convert_value;
  logic [BANK_W-1:0] convert_bank;
  logic [LANE_W-1:0] lane;
  logic [N_W-1:0] lane_start;
  logic coefficients_ok;

  // Find lane t's start (tW - 32) mod N and check both coefficients against N
  assign lane_start = (lane_base >= value_t'(WARMUP_INNER)) ?
      N_W'(lane_base - value_t'(WARMUP_INNER)) : N_W'(lane_base + n_value - value_t'(WARMUP_INNER));
  assign coefficients_ok = (value_t'(cfg.qpp_f1) < n_value) && (value_t'(cfg.qpp_f2) < n_value);

  // Position of a kept bit inside its period
  logic [COUNT_W-1:0] in_period;
  logic [2:0] period_step;
  logic second_bit;
  logic both_kept;
  logic [STEP_W-1:0] found_step;
  logic [PHASE_W-1:0] found_phase;

  always_comb begin
    in_period   = div_remainder[COUNT_W-1:0];
    period_step = '0;
    for (int p = 1; p < PUNCT_P_MAX; p++) begin
      if ((p < int'(cfg.punct_period)) && (prefix[p] <= in_period)) period_step = 3'(p);
    end
    second_bit = (in_period != prefix[period_step]);
    both_kept  = (cfg.punct_mask[2*period_step+:2] == 2'b11);
    found_step = STEP_W'(div_quotient) * STEP_W'(cfg.punct_period) + STEP_W'(period_step);
    if (both_kept) found_phase = {period_step, second_bit};
    else found_phase = {period_step, ~cfg.punct_mask[2*period_step]};
  end

  // Step counts for the reader and owner divisions
  logic [N_W-1:0] read_bit;

  assign read_bit = (lane_base >= value_t'(WARMUP_OUTER)) ? N_W'(lane_base - value_t'(WARMUP_OUTER)) : '0;

  // Step the derivation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      done <= 1'b0;
      derived <= '0;
      prefix <= '0;
      pattern_ok <= 1'b0;
      div_quotient <= '0;
      div_remainder <= '0;
      div_divisor <= '0;
      div_count <= '0;
      mul_acc <= '0;
      mul_x <= '0;
      mul_y <= '0;
      mul_count <= '0;
      mul_add_phase <= 1'b0;
      n_value <= '0;
      w_value <= '0;
      lane_base <= '0;
      lane_pos <= '0;
      u_value <= '0;
      delta_value <= '0;
      convert_value <= '0;
      convert_bank <= '0;
      lane <= '0;
    end else begin
      done <= 1'b0;

      // Advance the shared divider and multiplier
      if (div_count != '0) begin
        div_count <= div_count - 1'b1;
        if (div_trial >= {1'b0, div_divisor}) begin
          div_remainder <= DIVISOR_W'(div_trial - {1'b0, div_divisor});
          div_quotient  <= {div_quotient[DIV_W-2:0], 1'b1};
        end else begin
          div_remainder <= DIVISOR_W'(div_trial);
          div_quotient  <= {div_quotient[DIV_W-2:0], 1'b0};
        end
      end

      // Split a value into bank and offset by repeated subtraction of W
      if ((state == ST_BANK_PI || state == ST_BANK_DELTA || state == ST_BANK_DD) &&
          (convert_value >= w_value)) begin
        convert_value <= convert_value - w_value;
        convert_bank  <= convert_bank + 1'b1;
      end

      if (state == ST_MUL_V || state == ST_MUL_PI) begin
        mul_add_phase <= ~mul_add_phase;
        if (!mul_add_phase) begin
          mul_acc <= add_mod(mul_acc, mul_acc, n_value);
        end else begin
          if (mul_y[N_W-1]) mul_acc <= add_mod(mul_acc, mul_x, n_value);
          mul_y <= {mul_y[N_W-2:0], 1'b0};
          mul_count <= mul_count + 1'b1;
        end
      end

      case (state)
        ST_IDLE: begin
          if (start) begin
            derived <= '0;
            state   <= ST_PREP;
          end
        end

        // Register the pattern summary and divide the step count by P
        ST_PREP: begin
          prefix <= prefix_next;
          pattern_ok <= pattern_ok_next;
          if (period_ok && k_in_range) begin
            div_quotient <= DIV_W'(cfg.k) + DIV_W'(TAIL_STEPS);
            div_remainder <= '0;
            div_divisor <= DIVISOR_W'(cfg.punct_period);
            div_count <= DIV_COUNT_W'(DIV_W);
            state <= ST_DIV_STEPS;
          end else begin
            n_value <= '0;
            state   <= ST_N;
          end
        end

        ST_DIV_STEPS: begin
          if (div_count == '0) begin
            n_value <= value_t'(div_quotient) * value_t'(kappa) + value_t'(prefix[div_remainder[3:0]]);
            state <= ST_N;
          end
        end

        ST_N: begin
          w_value <= n_value >> LOG2_S;
          derived.n <= N_W'(n_value);
          derived.w <= W_W'(n_value >> LOG2_S);
          derived.s_divides_n <= (n_value != '0) && (n_value[LANE_W-1:0] == '0 || LOG2_S == 0);
          state <= ST_LEGAL;
        end

        // Skip everything else for a slot that no job can use
        ST_LEGAL: begin
          derived.valid <= pattern_ok && coefficients_ok;
          if (pattern_ok && coefficients_ok && derived.s_divides_n) begin
            state <= ST_ENC;
          end else begin
            state <= ST_DONE;
          end
        end

        ST_ENC: begin
          derived.enc_delta0 <= N_W'(add_mod(value_t'(cfg.qpp_f1), value_t'(cfg.qpp_f2), n_value));
          derived.enc_dd <= N_W'(add_mod(value_t'(cfg.qpp_f2), value_t'(cfg.qpp_f2), n_value));
          lane <= '0;
          lane_base <= '0;
          state <= ST_LANE;
        end

        ST_LANE: begin
          lane_pos <= lane_start;
          mul_y <= lane_start;
          mul_x <= value_t'(cfg.qpp_f2);
          mul_acc <= '0;
          mul_count <= '0;
          mul_add_phase <= 1'b0;
          state <= ST_MUL_V;
        end

        ST_MUL_V: begin
          if (mul_last) state <= ST_ADD_U;
        end

        // u = f2 p + f1 and delta = 2 f2 p + f2 + f1, modulo N
        ST_ADD_U: begin
          u_value <= add_mod(mul_acc, value_t'(cfg.qpp_f1), n_value);
          delta_value <= add_mod(mul_acc, mul_acc, n_value);
          state <= ST_ADD_DELTA;
        end

        ST_ADD_DELTA: begin
          delta_value <= add_mod(delta_value, value_t'(cfg.qpp_f2), n_value);
          mul_x <= u_value;
          mul_y <= lane_pos;
          mul_acc <= '0;
          mul_count <= '0;
          mul_add_phase <= 1'b0;
          state <= ST_MUL_PI;
        end

        ST_MUL_PI: begin
          if (mul_last) state <= ST_LOAD_PI;
        end

        ST_LOAD_PI: begin
          delta_value <= add_mod(delta_value, value_t'(cfg.qpp_f1), n_value);
          convert_value <= mul_acc;
          convert_bank <= '0;
          state <= ST_BANK_PI;
        end

        ST_BANK_PI: begin
          if (convert_value < w_value) begin
            derived.qpp_bank_pi[lane] <= convert_bank;
            if (lane == '0) derived.qpp_off_pi <= W_W'(convert_value);
            convert_value <= delta_value;
            convert_bank <= '0;
            state <= ST_BANK_DELTA;
          end
        end

        ST_BANK_DELTA: begin
          if (convert_value < w_value) begin
            derived.qpp_bank_delta[lane] <= convert_bank;
            if (lane == '0) derived.qpp_off_delta <= W_W'(convert_value);
            div_quotient <= read_bit;
            div_remainder <= '0;
            div_divisor <= kappa;
            div_count <= DIV_COUNT_W'(DIV_W);
            state <= ST_DIV_READ;
          end
        end

        // Outer reader start, the step holding kept bit max(tW - 64, 0)
        ST_DIV_READ: begin
          if (div_count == '0) state <= ST_FIND_READ;
        end

        ST_FIND_READ: begin
          derived.rd_step[lane] <= found_step;
          derived.rd_phase[lane] <= found_phase;
          div_quotient <= DIV_W'(lane_base);
          div_remainder <= '0;
          div_divisor <= kappa;
          div_count <= DIV_COUNT_W'(DIV_W);
          state <= ST_DIV_OWN;
        end

        // First owned step, the first step whose first kept bit is at least tW
        ST_DIV_OWN: begin
          if (div_count == '0) state <= ST_FIND_OWN;
        end

        ST_FIND_OWN: begin
          derived.own_step[lane] <= found_step + STEP_W'(second_bit);
          state <= ST_NEXT;
        end

        ST_NEXT: begin
          lane <= lane + 1'b1;
          lane_base <= lane_base + w_value;
          if (lane == LANE_W'(S - 1)) begin
            convert_value <= value_t'(derived.enc_dd);
            convert_bank <= '0;
            state <= ST_BANK_DD;
          end else begin
            state <= ST_LANE;
          end
        end

        ST_BANK_DD: begin
          if (convert_value < w_value) begin
            derived.qpp_bank_dd <= convert_bank;
            derived.qpp_off_dd <= W_W'(convert_value);
            state <= ST_DONE;
          end
        end

        ST_DONE: begin
          done  <= 1'b1;
          state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  assign busy = (state != ST_IDLE);

endmodule
