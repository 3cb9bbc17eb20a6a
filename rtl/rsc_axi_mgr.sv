// AXI4 manager

module rsc_axi_mgr
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rsc_axi_rd_if.mgr desc_rd,
    rsc_axi_rd_if.mgr enc_rd,
    rsc_axi_wr_if.mgr cpl_wr,
    rsc_axi_wr_if.mgr dma_wr,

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

  // One ID per client
  localparam logic [AXI_ID_W-1:0] ID_DESC_RD = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] ID_ENC_RD = AXI_ID_W'(1);
  localparam logic [AXI_ID_W-1:0] ID_CPL_WR = AXI_ID_W'(2);
  localparam logic [AXI_ID_W-1:0] ID_DMA_WR = AXI_ID_W'(3);

  // Fixed burst attributes
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL_NONBUF = 4'b0010;
  localparam logic [2:0] PROT_DATA = 3'b000;

  // Bursts in flight per direction, counted from request until last beat or response
  localparam int unsigned MAX_OUTSTANDING = 2;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);

  // Two-entry skid FIFOs on the R and W channels
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e             resp;
    logic                  last;
  } r_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_entry_t;

  typedef enum logic {
    WR_CLIENT_CPL = 1'b0,
    WR_CLIENT_DMA = 1'b1
  } wr_client_e;

  // Address beat in the port order of the AR and AW channels
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } address_t;

  // Build a client's address beat with the fixed burst attributes
  function automatic address_t address_beat(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr,
                                            logic [3:0] len);
    address_t beat;
    beat = '{
        id: id,
        addr: addr,
        len: AXI_LEN_W'(len),
        size: SIZE_8_BYTES,
        burst: BURST_INCR,
        cache: CACHE_NORMAL_NONBUF,
        prot: PROT_DATA
    };
    return beat;
  endfunction

  // Read address
  logic [OUTSTANDING_W-1:0] rd_outstanding;
  logic                     rd_slot_free;
  logic                     ar_load;
  logic                     r_burst_end;

  // Descriptor fetches go first, they never overlap an encoder job
  assign rd_slot_free      = !m_axi_arvalid && (rd_outstanding < OUTSTANDING_W'(MAX_OUTSTANDING));
  assign desc_rd.req_ready = rd_slot_free;
  assign enc_rd.req_ready  = rd_slot_free && !desc_rd.req_valid;
  assign ar_load           = rd_slot_free && (desc_rd.req_valid || enc_rd.req_valid);

  // Hold ARVALID until the handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  // Load the fixed attributes with each request, so every output reads 0 in reset and in the
  // cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
       m_axi_arprot} <= '0;
    end else if (ar_load) begin
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
       m_axi_arprot} <= desc_rd.req_valid ?
          address_beat(ID_DESC_RD, desc_rd.req_addr, desc_rd.req_len) :
          address_beat(ID_ENC_RD, enc_rd.req_addr, enc_rd.req_len);
    end
  end

  // Count reads from grant to last beat
  assign r_burst_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_outstanding <= '0;
    end else begin
      rd_outstanding <= rd_outstanding + OUTSTANDING_W'(ar_load) - OUTSTANDING_W'(r_burst_end);
    end
  end

  // Read data
  r_entry_t [  FIFO_DEPTH-1:0] r_fifo;
  logic                        r_wr_ptr;
  logic                        r_rd_ptr;
  logic     [FIFO_COUNT_W-1:0] r_count;
  logic     [FIFO_COUNT_W-1:0] r_count_next;
  logic                        r_push;
  logic                        r_pop;
  logic                        r_head_valid;
  r_entry_t                    r_head;

  assign r_push       = m_axi_rvalid && m_axi_rready;
  assign r_head_valid = (r_count != '0);
  assign r_head       = r_fifo[r_rd_ptr];

  // Route the head beat by ID, a beat with an unknown ID is dropped
  always_comb begin
    desc_rd.data_valid = 1'b0;
    enc_rd.data_valid  = 1'b0;
    r_pop              = 1'b0;
    if (r_head_valid) begin
      case (r_head.id)
        ID_DESC_RD: begin
          desc_rd.data_valid = 1'b1;
          r_pop              = desc_rd.data_ready;
        end
        ID_ENC_RD: begin
          enc_rd.data_valid = 1'b1;
          r_pop             = enc_rd.data_ready;
        end
        default: r_pop = 1'b1;
      endcase
    end
  end

  assign desc_rd.data      = r_head.data;
  assign desc_rd.data_last = r_head.last;
  assign desc_rd.data_err  = (r_head.resp != AXI_RESP_OKAY);
  assign desc_rd.data_resp = r_head.resp;
  assign enc_rd.data       = r_head.data;
  assign enc_rd.data_last  = r_head.last;
  assign enc_rd.data_err   = (r_head.resp != AXI_RESP_OKAY);
  assign enc_rd.data_resp  = r_head.resp;

  // Advance the read FIFO, ready only with a free entry
  assign r_count_next      = r_count + FIFO_COUNT_W'(r_push) - FIFO_COUNT_W'(r_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_count      <= '0;
      r_wr_ptr     <= 1'b0;
      r_rd_ptr     <= 1'b0;
      m_axi_rready <= 1'b0;
    end else begin
      r_count      <= r_count_next;
      r_wr_ptr     <= r_wr_ptr ^ r_push;
      r_rd_ptr     <= r_rd_ptr ^ r_pop;
      m_axi_rready <= (r_count_next < FIFO_COUNT_W'(FIFO_DEPTH));
    end
  end

  // Store the beat
  always_ff @(posedge clk) begin
    if (r_push) begin
      r_fifo[r_wr_ptr] <= '{
          id: m_axi_rid,
          data: m_axi_rdata,
          resp: axi_resp_e'(m_axi_rresp),
          last: m_axi_rlast
      };
    end
  end

  // Write address
  logic [OUTSTANDING_W-1:0] wr_outstanding;
  logic                     wr_slot_free;
  logic                     aw_load;
  logic                     b_accept;
  logic                     b_okay_accept;

  // Completion writes go first, they only follow the last data write of a job
  assign wr_slot_free     = !m_axi_awvalid && (wr_outstanding < OUTSTANDING_W'(MAX_OUTSTANDING));
  assign cpl_wr.req_ready = wr_slot_free;
  assign dma_wr.req_ready = wr_slot_free && !cpl_wr.req_valid;
  assign aw_load          = wr_slot_free && (cpl_wr.req_valid || dma_wr.req_valid);

  // Hold AWVALID until the handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
    end else if (aw_load) begin
      m_axi_awvalid <= 1'b1;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  // Load the write address like the read address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
       m_axi_awprot} <= '0;
    end else if (aw_load) begin
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
       m_axi_awprot} <= cpl_wr.req_valid ?
          address_beat(ID_CPL_WR, cpl_wr.req_addr, cpl_wr.req_len) :
          address_beat(ID_DMA_WR, dma_wr.req_addr, dma_wr.req_len);
    end
  end

  // Count writes from grant to response
  assign b_accept = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_outstanding <= '0;
    end else begin
      wr_outstanding <= wr_outstanding + OUTSTANDING_W'(aw_load) - OUTSTANDING_W'(b_accept);
    end
  end

  // Send write data in grant order because AXI4 has no write interleaving
  wr_client_e [  FIFO_DEPTH-1:0] order_fifo;
  logic                          order_wr_ptr;
  logic                          order_rd_ptr;
  logic       [FIFO_COUNT_W-1:0] order_count;
  logic                          order_pop;
  wr_client_e                    order_head;

  assign order_head = order_fifo[order_rd_ptr];

  // Push the client of each write grant, pop at its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_count  <= '0;
      order_wr_ptr <= 1'b0;
      order_rd_ptr <= 1'b0;
    end else begin
      order_count  <= order_count + FIFO_COUNT_W'(aw_load) - FIFO_COUNT_W'(order_pop);
      order_wr_ptr <= order_wr_ptr ^ aw_load;
      order_rd_ptr <= order_rd_ptr ^ order_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      order_fifo[order_wr_ptr] <= cpl_wr.req_valid ? WR_CLIENT_CPL : WR_CLIENT_DMA;
    end
  end

  // Write data
  w_entry_t [  FIFO_DEPTH-1:0] w_fifo;
  logic                        w_wr_ptr;
  logic                        w_rd_ptr;
  logic     [FIFO_COUNT_W-1:0] w_count;
  logic                        w_space;
  logic                        w_push;
  logic                        w_pop;
  w_entry_t                    w_in;

  assign w_space = (order_count != '0) && (w_count < FIFO_COUNT_W'(FIFO_DEPTH));

  // Take beats from the client at the head of the order
  always_comb begin
    cpl_wr.data_ready = 1'b0;
    dma_wr.data_ready = 1'b0;
    if (order_head == WR_CLIENT_CPL) begin
      cpl_wr.data_ready = w_space;
      w_push = w_space && cpl_wr.data_valid;
      w_in = '{data: cpl_wr.data, strb: cpl_wr.data_strb, last: cpl_wr.data_last};
    end else begin
      dma_wr.data_ready = w_space;
      w_push = w_space && dma_wr.data_valid;
      w_in = '{data: dma_wr.data, strb: dma_wr.data_strb, last: dma_wr.data_last};
    end
  end

  assign order_pop    = w_push && w_in.last;

  // Drive the W channel from the FIFO head
  assign m_axi_wvalid = (w_count != '0);
  assign m_axi_wdata  = w_fifo[w_rd_ptr].data;
  assign m_axi_wstrb  = w_fifo[w_rd_ptr].strb;
  assign m_axi_wlast  = w_fifo[w_rd_ptr].last;
  assign w_pop        = m_axi_wvalid && m_axi_wready;

  // Advance the write FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_count  <= '0;
      w_wr_ptr <= 1'b0;
      w_rd_ptr <= 1'b0;
    end else begin
      w_count  <= w_count + FIFO_COUNT_W'(w_push) - FIFO_COUNT_W'(w_pop);
      w_wr_ptr <= w_wr_ptr ^ w_push;
      w_rd_ptr <= w_rd_ptr ^ w_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_fifo <= '0;
    end else if (w_push) begin
      w_fifo[w_wr_ptr] <= w_in;
    end
  end

  // Write response
  logic                     b_valid_q;
  logic      [AXI_ID_W-1:0] b_id_q;
  axi_resp_e                b_resp_q;

  // Register the response, always ready after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      b_valid_q    <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      b_valid_q    <= b_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (b_accept) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= axi_resp_e'(m_axi_bresp);
    end
  end

  // Pass an OKAY handshake on in its own cycle, because IRQ_STATUS.CPL must not wait for the
  // response register
  assign b_okay_accept = b_accept && (m_axi_bresp == AXI_RESP_OKAY);
  assign cpl_wr.rsp_okay_handshake = b_okay_accept && (m_axi_bid == ID_CPL_WR);
  assign dma_wr.rsp_okay_handshake = b_okay_accept && (m_axi_bid == ID_DMA_WR);

  // Route the registered response by ID
  assign cpl_wr.rsp_valid = b_valid_q && (b_id_q == ID_CPL_WR);
  assign cpl_wr.rsp_err = (b_resp_q != AXI_RESP_OKAY);
  assign cpl_wr.rsp_resp = b_resp_q;
  assign dma_wr.rsp_valid = b_valid_q && (b_id_q == ID_DMA_WR);
  assign dma_wr.rsp_err = (b_resp_q != AXI_RESP_OKAY);
  assign dma_wr.rsp_resp = b_resp_q;

endmodule
