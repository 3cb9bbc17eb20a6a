// Max-log-MAP engine layout top

module rsc_map_engine_pnr
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input siso_mode_e               mode,
    input logic       [SCALE_W-1:0] scale,
    input trellis_t                 trellis,

    // Steps in
    input logic [STEPS-1:0] in_valid,
    input logic [STEPS-1:0] in_first,
    input logic [STEPS-1:0] in_known_start,
    input logic [STEPS-1:0] in_last,
    input logic [STEPS-1:0] in_end,
    input llr_t [STEPS-1:0] in_llr_a,
    input llr_t [STEPS-1:0] in_llr_b,
    input logic [STEPS-1:0][SISO_TAG_W-1:0] in_tag,
    input logic kill,

    // Results out
    output logic busy,
    output logic [STEPS-1:0] out_valid,
    output logic [STEPS-1:0][SISO_TAG_W-1:0] out_tag,
    output logic [STEPS-1:0] out_hard_m,
    output logic [STEPS-1:0][1:0] out_hard_c,
    output llr_t [STEPS-1:0] out_ext_a,
    output llr_t [STEPS-1:0] out_ext_b
);

  rsc_siso_if #(.STEPS(STEPS)) siso ();

  // Configuration and steps
  assign siso.mode = mode;
  assign siso.rule = RULE_HAGENAUER;
  assign siso.scale = scale;
  assign siso.trellis = trellis;
  assign siso.in_valid = in_valid;
  assign siso.in_first = in_first;
  assign siso.in_known_start = in_known_start;
  assign siso.in_last = in_last;
  assign siso.in_flush = 1'b0;
  assign siso.in_end = in_end;
  assign siso.kill = kill;
  assign siso.in_llr_a = in_llr_a;
  assign siso.in_llr_b = in_llr_b;
  assign siso.in_tag = in_tag;

  // Results
  assign busy = siso.busy;
  assign out_valid = siso.out_valid;
  assign out_tag = siso.out_tag;
  assign out_hard_m = siso.out_hard_m;
  assign out_hard_c = siso.out_hard_c;
  assign out_ext_a = siso.out_ext_a;
  assign out_ext_b = siso.out_ext_b;

  rsc_map_engine #(
      .STEPS(STEPS)
  ) u_map_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .siso (siso)
  );

endmodule
