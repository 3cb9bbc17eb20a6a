// AXI manager read client

interface rsc_axi_rd_if
  import rsc_pkg::*;
();

  // Burst request of len + 1 beats, the client splits bursts at 4 KB boundaries
  logic req_valid;
  logic req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [3:0] req_len;

  // Read data in request order, err set on a beat whose response was not OKAY
  logic data_valid;
  logic data_ready;
  logic [AXI_DATA_W-1:0] data;
  logic data_last;
  logic data_err;
  axi_resp_e data_resp;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_len,
      input data_valid,
      output data_ready,
      input data,
      input data_last,
      input data_err,
      input data_resp
  );

  modport mgr(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_len,
      output data_valid,
      input data_ready,
      output data,
      output data_last,
      output data_err,
      output data_resp
  );

endinterface
