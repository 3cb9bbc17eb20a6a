// AXI manager layout top

module rsc_axi_mgr_pnr
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor reads
    input  logic                       desc_rd_req_valid,
    output logic                       desc_rd_req_ready,
    input  logic      [AXI_ADDR_W-1:0] desc_rd_req_addr,
    input  logic      [           3:0] desc_rd_req_len,
    output logic                       desc_rd_data_valid,
    input  logic                       desc_rd_data_ready,
    output logic      [AXI_DATA_W-1:0] desc_rd_data,
    output logic                       desc_rd_data_last,
    output logic                       desc_rd_data_err,
    output axi_resp_e                  desc_rd_data_resp,

    // Encoder reads
    input  logic                       enc_rd_req_valid,
    output logic                       enc_rd_req_ready,
    input  logic      [AXI_ADDR_W-1:0] enc_rd_req_addr,
    input  logic      [           3:0] enc_rd_req_len,
    output logic                       enc_rd_data_valid,
    input  logic                       enc_rd_data_ready,
    output logic      [AXI_DATA_W-1:0] enc_rd_data,
    output logic                       enc_rd_data_last,
    output logic                       enc_rd_data_err,
    output axi_resp_e                  enc_rd_data_resp,

    // Completion writes
    input  logic                       cpl_wr_req_valid,
    output logic                       cpl_wr_req_ready,
    input  logic      [AXI_ADDR_W-1:0] cpl_wr_req_addr,
    input  logic      [           3:0] cpl_wr_req_len,
    input  logic                       cpl_wr_data_valid,
    output logic                       cpl_wr_data_ready,
    input  logic      [AXI_DATA_W-1:0] cpl_wr_data,
    input  logic      [AXI_STRB_W-1:0] cpl_wr_data_strb,
    input  logic                       cpl_wr_data_last,
    output logic                       cpl_wr_rsp_valid,
    output logic                       cpl_wr_rsp_err,
    output axi_resp_e                  cpl_wr_rsp_resp,
    output logic                       cpl_wr_rsp_okay_handshake,

    // Decoder output writes
    input  logic                       dma_wr_req_valid,
    output logic                       dma_wr_req_ready,
    input  logic      [AXI_ADDR_W-1:0] dma_wr_req_addr,
    input  logic      [           3:0] dma_wr_req_len,
    input  logic                       dma_wr_data_valid,
    output logic                       dma_wr_data_ready,
    input  logic      [AXI_DATA_W-1:0] dma_wr_data,
    input  logic      [AXI_STRB_W-1:0] dma_wr_data_strb,
    input  logic                       dma_wr_data_last,
    output logic                       dma_wr_rsp_valid,
    output logic                       dma_wr_rsp_err,
    output axi_resp_e                  dma_wr_rsp_resp,
    output logic                       dma_wr_rsp_okay_handshake,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,

    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,

    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  rsc_axi_rd_if desc_rd ();
  rsc_axi_rd_if enc_rd ();
  rsc_axi_wr_if cpl_wr ();
  rsc_axi_wr_if dma_wr ();

  // Client ports
  assign desc_rd.req_valid = desc_rd_req_valid;
  assign desc_rd_req_ready = desc_rd.req_ready;
  assign desc_rd.req_addr = desc_rd_req_addr;
  assign desc_rd.req_len = desc_rd_req_len;
  assign desc_rd_data_valid = desc_rd.data_valid;
  assign desc_rd.data_ready = desc_rd_data_ready;
  assign desc_rd_data = desc_rd.data;
  assign desc_rd_data_last = desc_rd.data_last;
  assign desc_rd_data_err = desc_rd.data_err;
  assign desc_rd_data_resp = desc_rd.data_resp;

  assign enc_rd.req_valid = enc_rd_req_valid;
  assign enc_rd_req_ready = enc_rd.req_ready;
  assign enc_rd.req_addr = enc_rd_req_addr;
  assign enc_rd.req_len = enc_rd_req_len;
  assign enc_rd_data_valid = enc_rd.data_valid;
  assign enc_rd.data_ready = enc_rd_data_ready;
  assign enc_rd_data = enc_rd.data;
  assign enc_rd_data_last = enc_rd.data_last;
  assign enc_rd_data_err = enc_rd.data_err;
  assign enc_rd_data_resp = enc_rd.data_resp;

  assign cpl_wr.req_valid = cpl_wr_req_valid;
  assign cpl_wr_req_ready = cpl_wr.req_ready;
  assign cpl_wr.req_addr = cpl_wr_req_addr;
  assign cpl_wr.req_len = cpl_wr_req_len;
  assign cpl_wr.data_valid = cpl_wr_data_valid;
  assign cpl_wr_data_ready = cpl_wr.data_ready;
  assign cpl_wr.data = cpl_wr_data;
  assign cpl_wr.data_strb = cpl_wr_data_strb;
  assign cpl_wr.data_last = cpl_wr_data_last;
  assign cpl_wr_rsp_valid = cpl_wr.rsp_valid;
  assign cpl_wr_rsp_err = cpl_wr.rsp_err;
  assign cpl_wr_rsp_resp = cpl_wr.rsp_resp;
  assign cpl_wr_rsp_okay_handshake = cpl_wr.rsp_okay_handshake;

  assign dma_wr.req_valid = dma_wr_req_valid;
  assign dma_wr_req_ready = dma_wr.req_ready;
  assign dma_wr.req_addr = dma_wr_req_addr;
  assign dma_wr.req_len = dma_wr_req_len;
  assign dma_wr.data_valid = dma_wr_data_valid;
  assign dma_wr_data_ready = dma_wr.data_ready;
  assign dma_wr.data = dma_wr_data;
  assign dma_wr.data_strb = dma_wr_data_strb;
  assign dma_wr.data_last = dma_wr_data_last;
  assign dma_wr_rsp_valid = dma_wr.rsp_valid;
  assign dma_wr_rsp_err = dma_wr.rsp_err;
  assign dma_wr_rsp_resp = dma_wr.rsp_resp;
  assign dma_wr_rsp_okay_handshake = dma_wr.rsp_okay_handshake;

  rsc_axi_mgr u_axi_mgr (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_rd      (desc_rd),
      .enc_rd       (enc_rd),
      .cpl_wr       (cpl_wr),
      .dma_wr       (dma_wr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
