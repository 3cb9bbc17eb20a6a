// Ingress to frame synchronizer

interface rsc_rx_sym_if
  import rsc_pkg::*;
();

  // Downstream can advance by one symbol pair
  logic ready;

  // One symbol pair taken, erased and disabled channels already zero
  logic step;
  sym_t [NUM_CHANNELS-1:0] sym;

  modport ingress(input ready, output step, output sym);

  modport sync(output ready, input step, input sym);

endinterface
