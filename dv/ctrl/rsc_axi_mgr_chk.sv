// AXI manager checks

module rsc_axi_mgr_chk
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  desc_req_valid,
    input logic                  desc_req_ready,
    input logic [AXI_ADDR_W-1:0] desc_req_addr,
    input logic [           3:0] desc_req_len,
    input logic                  enc_req_valid,
    input logic                  enc_req_ready,
    input logic [AXI_ADDR_W-1:0] enc_req_addr,
    input logic [           3:0] enc_req_len,
    input logic                  cpl_req_valid,
    input logic                  cpl_req_ready,
    input logic [AXI_ADDR_W-1:0] cpl_req_addr,
    input logic [           3:0] cpl_req_len,
    input logic                  dma_req_valid,
    input logic                  dma_req_ready,
    input logic [AXI_ADDR_W-1:0] dma_req_addr,
    input logic [           3:0] dma_req_len,

    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic                  m_axi_rlast
);

  localparam int unsigned PAGE_BEATS = 512;
  localparam int unsigned MAX_OUTSTANDING = 2;

  int unsigned rd_bursts;
  int unsigned wr_bursts;
  int unsigned w_beats;

  // A burst that stays inside its 4 KB page
  function automatic logic in_page(logic [8:0] beat, logic [3:0] len);
    return (32'(beat) + 32'(len)) < PAGE_BEATS;
  endfunction

  // Count bursts in flight and write beats on the bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_bursts <= 0;
      wr_bursts <= 0;
      w_beats   <= 0;
    end else begin
      rd_bursts <= rd_bursts + 32'(m_axi_arvalid && m_axi_arready) -
          32'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      wr_bursts <= wr_bursts + 32'(m_axi_awvalid && m_axi_awready) - 32'(m_axi_bvalid && m_axi_bready);
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats <= m_axi_wlast ? 0 : w_beats + 1;
      end
    end
  end

  // Client requests stay in their page
  assert property (@(posedge clk) disable iff (!rst_n) desc_req_valid |-> in_page(
      desc_req_addr[11:3], desc_req_len
  ))
  else $error("%m: descriptor read crosses 4 KB at %h", desc_req_addr);
  assert property (@(posedge clk) disable iff (!rst_n) enc_req_valid |-> in_page(
      enc_req_addr[11:3], enc_req_len
  ))
  else $error("%m: encoder read crosses 4 KB at %h", enc_req_addr);
  assert property (@(posedge clk) disable iff (!rst_n) cpl_req_valid |-> in_page(
      cpl_req_addr[11:3], cpl_req_len
  ))
  else $error("%m: completion write crosses 4 KB at %h", cpl_req_addr);
  assert property (@(posedge clk) disable iff (!rst_n) dma_req_valid |-> in_page(
      dma_req_addr[11:3], dma_req_len
  ))
  else $error("%m: data write crosses 4 KB at %h", dma_req_addr);

  // Client requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) desc_req_valid && !desc_req_ready |=>
      desc_req_valid && $stable(
      desc_req_addr
  ) && $stable(
      desc_req_len
  ))
  else $error("%m: descriptor read request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) enc_req_valid && !enc_req_ready |=>
      enc_req_valid && $stable(
      enc_req_addr
  ) && $stable(
      enc_req_len
  ))
  else $error("%m: encoder read request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) cpl_req_valid && !cpl_req_ready |=>
      cpl_req_valid && $stable(
      cpl_req_addr
  ) && $stable(
      cpl_req_len
  ))
  else $error("%m: completion write request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) dma_req_valid && !dma_req_ready |=>
      dma_req_valid && $stable(
      dma_req_addr
  ) && $stable(
      dma_req_len
  ))
  else $error("%m: data write request dropped");

  // Bus valid held with stable payload until ready
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("%m: AR changed before arready");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("%m: AW changed before awready");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("%m: W changed before wready");

  // Nothing offered in reset or in the cycle after it. The first edge is skipped because the outputs hold their
  // random initial values until that edge resets them.
  bit clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  assert property (@(posedge clk) clocked && $past(
      !rst_n
  ) |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_rready)
  else $error("%m: valid or ready high after a reset cycle");

  // At most two bursts in flight per direction
  assert property (@(posedge clk) disable iff (!rst_n) rd_bursts <= MAX_OUTSTANDING)
  else $error("%m: %0d read bursts in flight", rd_bursts);
  assert property (@(posedge clk) disable iff (!rst_n) wr_bursts <= MAX_OUTSTANDING)
  else $error("%m: %0d write bursts in flight", wr_bursts);

  // Bursts within the manager limit
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> 32'(m_axi_arlen) < AXI_MAX_BURST)
  else $error("%m: read burst of %0d beats", m_axi_arlen + 1);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> 32'(m_axi_awlen) < AXI_MAX_BURST)
  else $error("%m: write burst of %0d beats", m_axi_awlen + 1);

  // Fixed IDs per client
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid < 2)
  else $error("%m: read ID %0d", m_axi_arid);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awid == 2 || m_axi_awid == 3)
  else $error("%m: write ID %0d", m_axi_awid);

  // A W burst never runs past sixteen beats
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_beats < AXI_MAX_BURST)
  else $error("%m: W burst without wlast");

endmodule

bind rsc_axi_mgr rsc_axi_mgr_chk u_rsc_axi_mgr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .desc_req_valid(desc_rd.req_valid),
    .desc_req_ready(desc_rd.req_ready),
    .desc_req_addr (desc_rd.req_addr),
    .desc_req_len  (desc_rd.req_len),
    .enc_req_valid (enc_rd.req_valid),
    .enc_req_ready (enc_rd.req_ready),
    .enc_req_addr  (enc_rd.req_addr),
    .enc_req_len   (enc_rd.req_len),
    .cpl_req_valid (cpl_wr.req_valid),
    .cpl_req_ready (cpl_wr.req_ready),
    .cpl_req_addr  (cpl_wr.req_addr),
    .cpl_req_len   (cpl_wr.req_len),
    .dma_req_valid (dma_wr.req_valid),
    .dma_req_ready (dma_wr.req_ready),
    .dma_req_addr  (dma_wr.req_addr),
    .dma_req_len   (dma_wr.req_len),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rlast   (m_axi_rlast)
);
