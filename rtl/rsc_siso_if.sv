// SISO engine step interface

interface rsc_siso_if
  import rsc_pkg::*;
();

  // Half-iteration configuration, stable while a half runs
  siso_mode_e mode;
  rel_rule_e rule;
  logic [SCALE_W-1:0] scale;
  trellis_t trellis;

  // Step input, one step per clock, no backpressure
  logic in_valid;
  logic in_first;
  logic in_known_start;
  logic in_last;
  logic in_flush;
  logic in_end;
  llr_t in_llr_a;
  llr_t in_llr_b;
  logic [SISO_TAG_W-1:0] in_tag;

  // Stream abandon, and steps still to deliver without further input
  logic kill;
  logic busy;

  // Decided step output, in step order
  logic out_valid;
  logic [SISO_TAG_W-1:0] out_tag;
  logic out_hard_m;
  logic [1:0] out_hard_c;
  llr_t out_ext_a;
  llr_t out_ext_b;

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
