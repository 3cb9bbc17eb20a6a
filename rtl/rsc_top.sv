// roller-sccc top level

module rsc_top
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic             s_a_tvalid,
    output logic             s_a_tready,
    input  logic [SYM_W-1:0] s_a_tdata,
    input  logic [      0:0] s_a_tuser,

    input  logic             s_b_tvalid,
    output logic             s_b_tready,
    input  logic [SYM_W-1:0] s_b_tdata,
    input  logic [      0:0] s_b_tuser,

    output logic       m_mod_tvalid,
    input  logic       m_mod_tready,
    output logic [0:0] m_mod_tdata,
    output logic       m_mod_tlast,
    output logic [0:0] m_mod_tuser,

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
    output logic                  m_axi_rready,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq
);

  // Unit interfaces
  rsc_cfg_if cfg ();
  rsc_rx_cfg_if rx_cfg ();
  rsc_job_ctl_if job_ctl ();
  rsc_rx_sym_if rx_sym ();
  rsc_frame_if frame ();
  rsc_llr_rd_if #(
      .S    (S),
      .STEPS(STEPS)
  ) llr_rd ();
  rsc_job_if dec_job ();
  rsc_job_if enc_job ();
  rsc_axi_rd_if desc_rd ();
  rsc_axi_rd_if enc_rd ();
  rsc_axi_wr_if cpl_wr ();
  rsc_axi_wr_if dma_wr ();

  // Registers
  rsc_regfile #(
      .S    (S),
      .STEPS(STEPS)
  ) u_regfile (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .cfg        (cfg),
      .rx         (rx_cfg),
      .job        (job_ctl)
  );

  // Receive path
  rsc_ingress u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_a_tvalid(s_a_tvalid),
      .s_a_tready(s_a_tready),
      .s_a_tdata (s_a_tdata),
      .s_a_tuser (s_a_tuser),
      .s_b_tvalid(s_b_tvalid),
      .s_b_tready(s_b_tready),
      .s_b_tdata (s_b_tdata),
      .s_b_tuser (s_b_tuser),
      .cfg       (rx_cfg),
      .sym       (rx_sym)
  );

  rsc_frame_sync u_frame_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .sym  (rx_sym),
      .cfg  (rx_cfg),
      .frame(frame)
  );

  rsc_llr_store #(
      .S    (S),
      .STEPS(STEPS)
  ) u_llr_store (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .rd   (llr_rd)
  );

  // Decode datapath
  rsc_decoder #(
      .S    (S),
      .STEPS(STEPS)
  ) u_decoder (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (dec_job),
      .llr  (llr_rd),
      .dma  (dma_wr)
  );

  // Encoder, its marker is the receive path marker register
  rsc_encoder u_encoder (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (enc_job),
      .rd          (enc_rd),
      .marker      (rx_cfg.marker),
      .m_mod_tvalid(m_mod_tvalid),
      .m_mod_tready(m_mod_tready),
      .m_mod_tdata (m_mod_tdata),
      .m_mod_tlast (m_mod_tlast),
      .m_mod_tuser (m_mod_tuser)
  );

  // Job control
  rsc_job_engine u_job_engine (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .ctl    (job_ctl),
      .frames (llr_rd),
      .desc_rd(desc_rd),
      .cpl_wr (cpl_wr),
      .dec    (dec_job),
      .enc    (enc_job)
  );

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
