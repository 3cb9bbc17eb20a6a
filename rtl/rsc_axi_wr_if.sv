// AXI manager write client

interface rsc_axi_wr_if
  import rsc_pkg::*;
();

  // Burst request of len + 1 beats, the client splits bursts at 4 KB boundaries
  logic req_valid;
  logic req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [3:0] req_len;

  // Write data in request order, exactly len + 1 beats per request
  logic data_valid;
  logic data_ready;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] data_strb;
  logic data_last;

  // One response per request in request order, always accepted
  logic rsp_valid;
  logic rsp_err;
  axi_resp_e rsp_resp;

  // OKAY response in its handshake cycle, the clock before rsp_valid
  logic rsp_okay_handshake;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_len,
      output data_valid,
      input data_ready,
      output data,
      output data_strb,
      output data_last,
      input rsp_valid,
      input rsp_err,
      input rsp_resp,
      input rsp_okay_handshake
  );

  modport mgr(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_len,
      input data_valid,
      output data_ready,
      input data,
      input data_strb,
      input data_last,
      output rsp_valid,
      output rsp_err,
      output rsp_resp,
      output rsp_okay_handshake
  );

endinterface
