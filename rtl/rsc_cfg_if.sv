// Active configuration from the register file

interface rsc_cfg_if
  import rsc_pkg::*;
();

  logic enable;
  trellis_t trellis_outer;
  trellis_t trellis_inner;

  // Slot named by the user, and that slot's active registers as a combinational selection
  logic [SLOT_W-1:0] sel_slot;
  logic slot_committed;
  slot_cfg_t slot_cfg;
  slot_derived_t slot_der;

  // High from a descriptor fetch until its completion is written, and low for at least one
  // clock between jobs. The active edge tables change only in a clock where it is low.
  logic job_active;

  modport regfile(
      output enable,
      output slot_committed,
      output slot_cfg,
      output slot_der,
      output trellis_outer,
      output trellis_inner,
      input sel_slot,
      input job_active
  );

  modport user(
      input enable,
      input slot_committed,
      input slot_cfg,
      input slot_der,
      input trellis_outer,
      input trellis_inner,
      output sel_slot,
      output job_active
  );

endinterface
