// Frame synchronizer to LLR store

interface rsc_frame_if
  import rsc_pkg::*;
();

  // High while a frame is open or a buffer is free
  logic ready;

  // Next symbol of the open frame, with wr_first opening a frame of segment length w
  logic wr_en;
  logic wr_first;
  logic [W_W-1:0] wr_w;
  llr_t wr_llr;

  // Queue a record. A frame record also closes the open frame.
  logic rec_push;
  frame_rec_t rec;

  modport sync(
      input ready,
      output wr_en,
      output wr_first,
      output wr_w,
      output wr_llr,
      output rec_push,
      output rec
  );

  modport store(
      output ready,
      input wr_en,
      input wr_first,
      input wr_w,
      input wr_llr,
      input rec_push,
      input rec
  );

endinterface
