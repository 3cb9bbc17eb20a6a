// AXI manager cover points

module rsc_axi_mgr_cov (
    input logic clk,
    input logic rst_n,

    input logic desc_data_valid,
    input logic desc_data_err,
    input logic enc_data_valid,
    input logic enc_data_err,
    input logic cpl_rsp_valid,
    input logic cpl_rsp_err,
    input logic dma_rsp_valid,
    input logic dma_rsp_err,

    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast
);

  int unsigned rd_bursts;
  int unsigned wr_bursts;

  // Count bursts in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_bursts <= 0;
      wr_bursts <= 0;
    end else begin
      rd_bursts <= rd_bursts + 32'(m_axi_arvalid && m_axi_arready) -
          32'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      wr_bursts <= wr_bursts + 32'(m_axi_awvalid && m_axi_awready) - 32'(m_axi_bvalid && m_axi_bready);
    end
  end

  // Two bursts outstanding in each direction
  c_two_reads :
  cover property (@(posedge clk) disable iff (!rst_n) rd_bursts == 2);
  c_two_writes :
  cover property (@(posedge clk) disable iff (!rst_n) wr_bursts == 2);

  // Error response on every transfer kind
  c_err_desc_read :
  cover property (@(posedge clk) disable iff (!rst_n) desc_data_valid && desc_data_err);
  c_err_data_read :
  cover property (@(posedge clk) disable iff (!rst_n) enc_data_valid && enc_data_err);
  c_err_data_write :
  cover property (@(posedge clk) disable iff (!rst_n) dma_rsp_valid && dma_rsp_err);
  c_err_cpl_write :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_rsp_valid && cpl_rsp_err);

endmodule

bind rsc_axi_mgr rsc_axi_mgr_cov u_rsc_axi_mgr_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .desc_data_valid(desc_rd.data_valid),
    .desc_data_err  (desc_rd.data_err),
    .enc_data_valid (enc_rd.data_valid),
    .enc_data_err   (enc_rd.data_err),
    .cpl_rsp_valid  (cpl_wr.rsp_valid),
    .cpl_rsp_err    (cpl_wr.rsp_err),
    .dma_rsp_valid  (dma_wr.rsp_valid),
    .dma_rsp_err    (dma_wr.rsp_err),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rlast    (m_axi_rlast)
);
