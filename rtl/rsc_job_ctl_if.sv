// Ring registers, abort, halt and error log between the register file and the job engine

interface rsc_job_ctl_if
  import rsc_pkg::*;
();

  localparam int unsigned RING_IDX_W = 16;

  logic [AXI_ADDR_W-1:0] sq_base;
  logic [3:0] sq_log2_size;
  logic [RING_IDX_W-1:0] sq_tail;
  logic [RING_IDX_W-1:0] sq_head;
  logic [AXI_ADDR_W-1:0] cq_base;
  logic [3:0] cq_log2_size;
  logic [RING_IDX_W-1:0] cq_head;
  logic [RING_IDX_W-1:0] cq_tail;

  // Abort names the submission index of the job to stop
  logic abort_req;
  logic [RING_IDX_W-1:0] abort_index;
  logic halt_clear;
  logic halted;

  // One pulse per completion written, with its status
  logic cpl_event;
  status_e cpl_status;
  logic [ITER_W-1:0] cpl_iters;

  // OKAY response of a completion write in its handshake cycle, the clock before cpl_event
  logic cpl_okay_handshake;

  // Error log entry
  logic err_valid;
  logic [3:0] err_source;
  logic [7:0] err_code;
  logic [RING_IDX_W-1:0] err_sq_index;
  logic [31:0] err_tag;
  logic [AXI_ADDR_W-1:0] err_addr;

  modport regfile(
      output sq_base,
      output sq_log2_size,
      output sq_tail,
      input sq_head,
      output cq_base,
      output cq_log2_size,
      output cq_head,
      input cq_tail,
      output abort_req,
      output abort_index,
      output halt_clear,
      input halted,
      input cpl_event,
      input cpl_status,
      input cpl_iters,
      input cpl_okay_handshake,
      input err_valid,
      input err_source,
      input err_code,
      input err_sq_index,
      input err_tag,
      input err_addr
  );

  modport engine(
      input sq_base,
      input sq_log2_size,
      input sq_tail,
      output sq_head,
      input cq_base,
      input cq_log2_size,
      input cq_head,
      output cq_tail,
      input abort_req,
      input abort_index,
      input halt_clear,
      output halted,
      output cpl_event,
      output cpl_status,
      output cpl_iters,
      output cpl_okay_handshake,
      output err_valid,
      output err_source,
      output err_code,
      output err_sq_index,
      output err_tag,
      output err_addr
  );

endinterface
