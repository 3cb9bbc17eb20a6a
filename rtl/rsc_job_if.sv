// Job dispatch to the decoder or the encoder

interface rsc_job_if
  import rsc_pkg::*;
();

  // Start pulse, the job fields stay stable from start until done
  logic start;
  logic [SLOT_W-1:0] slot;
  slot_cfg_t slot_cfg;
  slot_derived_t slot_der;
  crc_cols_t crc_cols;
  trellis_t trellis_outer;
  trellis_t trellis_inner;
  logic [ITER_W-1:0] max_iter;
  logic [1:0] stop_mask;
  logic [AXI_ADDR_W-1:0] out_addr;
  logic [AXI_ADDR_W-1:0] in_addr;
  frame_rec_t frame;

  // Stop request, held until done, for an abort or an error elsewhere
  logic stop;

  // Done pulse, exactly one per start, after every data write has its response
  logic done;
  status_e done_status;
  logic [ITER_W-1:0] done_iters;
  logic [31:0] done_corrected;

  // Error details, the error log fields of a PARITY or BUS entry
  mem_id_e done_err_mem;
  axi_resp_e done_err_resp;
  logic [AXI_ADDR_W-1:0] done_err_addr;

  modport engine(
      output start,
      output slot,
      output slot_cfg,
      output slot_der,
      output crc_cols,
      output trellis_outer,
      output trellis_inner,
      output max_iter,
      output stop_mask,
      output out_addr,
      output in_addr,
      output frame,
      output stop,
      input done,
      input done_status,
      input done_iters,
      input done_corrected,
      input done_err_mem,
      input done_err_resp,
      input done_err_addr
  );

  modport unit(
      input start,
      input slot,
      input slot_cfg,
      input slot_der,
      input crc_cols,
      input trellis_outer,
      input trellis_inner,
      input max_iter,
      input stop_mask,
      input out_addr,
      input in_addr,
      input frame,
      input stop,
      output done,
      output done_status,
      output done_iters,
      output done_corrected,
      output done_err_mem,
      output done_err_resp,
      output done_err_addr
  );

endinterface
