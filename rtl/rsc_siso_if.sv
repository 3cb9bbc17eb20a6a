// SISO engine step interface

interface rsc_siso_if
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1
);

  // Half-iteration configuration, stable while a half runs
  siso_mode_e mode;
  rel_rule_e rule;
  logic [SCALE_W-1:0] scale;
  trellis_t trellis;

  // Step input, up to STEPS steps per clock, no backpressure. Step 0 of a clock precedes step 1,
  // and either can come alone. A flush clock carries no step.
  logic [STEPS-1:0] in_valid;
  logic [STEPS-1:0] in_first;
  logic [STEPS-1:0] in_known_start;
  logic [STEPS-1:0] in_last;
  logic in_flush;
  logic [STEPS-1:0] in_end;
  llr_t [STEPS-1:0] in_llr_a;
  llr_t [STEPS-1:0] in_llr_b;
  logic [STEPS-1:0][SISO_TAG_W-1:0] in_tag;

  // Stream abandon, and steps still to deliver without further input
  logic kill;
  logic busy;

  // Decided step output, in step order, result 0 of a clock before result 1
  logic [STEPS-1:0] out_valid;
  logic [STEPS-1:0][SISO_TAG_W-1:0] out_tag;
  logic [STEPS-1:0] out_hard_m;
  logic [STEPS-1:0][1:0] out_hard_c;
  llr_t [STEPS-1:0] out_ext_a;
  llr_t [STEPS-1:0] out_ext_b;

  modport ctrl(
      output mode,
      output rule,
      output scale,
      output trellis,
      output in_valid,
      output in_first,
      output in_known_start,
      output in_last,
      output in_flush,
      output in_end,
      output in_llr_a,
      output in_llr_b,
      output in_tag,
      output kill,
      input busy,
      input out_valid,
      input out_tag,
      input out_hard_m,
      input out_hard_c,
      input out_ext_a,
      input out_ext_b
  );

  modport engine(
      input mode,
      input rule,
      input scale,
      input trellis,
      input in_valid,
      input in_first,
      input in_known_start,
      input in_last,
      input in_flush,
      input in_end,
      input in_llr_a,
      input in_llr_b,
      input in_tag,
      input kill,
      output busy,
      output out_valid,
      output out_tag,
      output out_hard_m,
      output out_hard_c,
      output out_ext_a,
      output out_ext_b
  );

endinterface
