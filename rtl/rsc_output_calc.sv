// SISO output calculator

module rsc_output_calc
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input siso_mode_e mode,
    input logic [SCALE_W-1:0] scale,

    input logic read_valid,
    input state_t read_state,
    input logic [M_MAX-1:0] exit_hm,
    input logic [M_MAX-1:0] exit_hc1,
    input logic [M_MAX-1:0] exit_hc0,
    input rel_t [M_MAX-1:0] exit_r0,
    input rel_t [M_MAX-1:0] exit_r1,
    input logic [SISO_TAG_W-1:0] read_tag,
    input llr_t read_prior_a,
    input llr_t read_prior_b,

    output logic out_valid,
    output logic [SISO_TAG_W-1:0] out_tag,
    output logic out_hard_m,
    output logic [1:0] out_hard_c,
    output llr_t out_ext_a,
    output llr_t out_ext_b
);

  localparam int unsigned SOFT_W = REL_W + 1;
  localparam int unsigned DIFF_W = SOFT_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + SCALE_W + 1;
  localparam int unsigned SCALE_SHIFT = $clog2(SCALE_ONE);

  typedef logic signed [SOFT_W-1:0] soft_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Subtract the prior from the signed reliability, then scale, round and clip
  function automatic llr_t extrinsic(logic hard, rel_t rel, llr_t prior, logic [SCALE_W-1:0] gain);
    soft_t soft_value;
    diff_t diff;
    product_t product;
    product_t rounded;

    soft_value = hard ? -soft_t'({1'b0, rel}) : soft_t'({1'b0, rel});
    diff = diff_t'(soft_value) - diff_t'(prior);
    product = product_t'(diff) * product_t'({1'b0, gain});
    rounded = (product + product_t'(SCALE_ONE / 2)) >>> SCALE_SHIFT;
    if (rounded > product_t'(LLR_MAX)) begin
      return llr_t'(LLR_MAX);
    end else if (rounded < -product_t'(LLR_MAX)) begin
      return llr_t'(-LLR_MAX);
    end
    return llr_t'(rounded);
  endfunction

  // Read the exit stage of the chosen state
  logic exit_valid;
  logic [SISO_TAG_W-1:0] exit_tag;
  logic exit_hm_bit;
  logic exit_hc1_bit;
  logic exit_hc0_bit;
  rel_t exit_r0_value;
  rel_t exit_r1_value;
  llr_t exit_prior_a;
  llr_t exit_prior_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exit_valid <= 1'b0;
    end else begin
      exit_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      exit_tag <= read_tag;
      exit_hm_bit <= exit_hm[read_state];
      exit_hc1_bit <= exit_hc1[read_state];
      exit_hc0_bit <= exit_hc0[read_state];
      exit_r0_value <= exit_r0[read_state];
      exit_r1_value <= exit_r1[read_state];
      exit_prior_a <= read_prior_a;
      exit_prior_b <= read_prior_b;
    end
  end

  // Form the extrinsics
  llr_t ext_a;
  llr_t ext_b;

  always_comb begin
    if (mode == MODE_OUTER) begin
      ext_a = extrinsic(exit_hc1_bit, exit_r1_value, exit_prior_a, scale);
      ext_b = extrinsic(exit_hc0_bit, exit_r0_value, exit_prior_b, scale);
    end else begin
      ext_a = extrinsic(exit_hm_bit, exit_r0_value, exit_prior_a, scale);
      ext_b = '0;
    end
  end

  // Register the results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= exit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (exit_valid) begin
      out_tag <= exit_tag;
      out_hard_m <= exit_hm_bit;
      out_hard_c <= {exit_hc1_bit, exit_hc0_bit};
      out_ext_a <= ext_a;
      out_ext_b <= ext_b;
    end
  end

endmodule
