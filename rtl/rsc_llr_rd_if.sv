// Channel LLR store read side

interface rsc_llr_rd_if
  import rsc_pkg::*;
#(
    parameter int unsigned S = S_LARGE,
    parameter int unsigned STEPS = 1
);

  // Head of the record queue, frames and loss records in arrival order.
  // Pulse rec_pop for one clock to drop the head record and release its frame buffer.
  logic rec_valid;
  frame_rec_t rec;
  logic rec_pop;

  // Frame buffer that holds the head frame, named in parity error reports
  logic rec_buffer;

  // Reads of the head frame, one per port and clock, port A at index 0. Each port has one offset
  // in symbols common to all S banks. Legal only while rec_valid is high and rec.loss is low.
  // Bank t at offset j holds frame symbol t * W + j.
  logic [STEPS-1:0] rd_en;
  logic [STEPS-1:0][W_W-1:0] rd_offset;

  // Read data of each port, two clocks after its rd_en
  logic [STEPS-1:0] rd_valid;
  llr_t [STEPS-1:0][S-1:0] rd_llr;
  logic [STEPS-1:0] rd_parity_err;
  logic [STEPS-1:0][BANK_W-1:0] rd_err_bank;

  modport store(
      output rec_valid,
      output rec,
      input rec_pop,
      output rec_buffer,
      input rd_en,
      input rd_offset,
      output rd_valid,
      output rd_llr,
      output rd_parity_err,
      output rd_err_bank
  );

  // Record consumer (job engine)
  modport job(input rec_valid, input rec, output rec_pop);

  // Frame reader (decode datapath)
  modport reader(
      input rec_valid,
      input rec,
      input rec_buffer,
      output rd_en,
      output rd_offset,
      input rd_valid,
      input rd_llr,
      input rd_parity_err,
      input rd_err_bank
  );

  // Record consumer and reader in one unit
  modport user(
      input rec_valid,
      input rec,
      input rec_buffer,
      output rec_pop,
      output rd_en,
      output rd_offset,
      input rd_valid,
      input rd_llr,
      input rd_parity_err,
      input rd_err_bank
  );

endinterface
