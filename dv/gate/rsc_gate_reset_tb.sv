// Gate-level reset testbench

`timescale 1ns / 1ps

module rsc_gate_reset_tb;

  localparam int RESET_CLOCKS = 8;
  localparam int CHECK_CLOCKS = 32;
  localparam real HALF_PERIOD = 7.8125;

  reg clk;
  reg rst_n;

  // Inputs held idle
  reg s_a_tvalid;
  reg [5:0] s_a_tdata;
  reg [0:0] s_a_tuser;
  reg s_b_tvalid;
  reg [5:0] s_b_tdata;
  reg [0:0] s_b_tuser;
  reg m_mod_tready;
  reg m_axi_awready;
  reg m_axi_wready;
  reg [3:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  reg m_axi_arready;
  reg [3:0] m_axi_rid;
  reg [63:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [11:0] apb_paddr;
  reg [31:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;

  // Outputs
  wire s_a_tready;
  wire s_b_tready;
  wire m_mod_tvalid;
  wire [0:0] m_mod_tdata;
  wire m_mod_tlast;
  wire [0:0] m_mod_tuser;
  wire [3:0] m_axi_awid;
  wire [63:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [63:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  rsc_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_a_tvalid   (s_a_tvalid),
      .s_a_tready   (s_a_tready),
      .s_a_tdata    (s_a_tdata),
      .s_a_tuser    (s_a_tuser),
      .s_b_tvalid   (s_b_tvalid),
      .s_b_tready   (s_b_tready),
      .s_b_tdata    (s_b_tdata),
      .s_b_tuser    (s_b_tuser),
      .m_mod_tvalid (m_mod_tvalid),
      .m_mod_tready (m_mod_tready),
      .m_mod_tdata  (m_mod_tdata),
      .m_mod_tlast  (m_mod_tlast),
      .m_mod_tuser  (m_mod_tuser),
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
      .m_axi_rready (m_axi_rready),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // Report every output port that is X or Z
  integer unknown;

  task automatic check_output(input string name, input logic [63:0] value, input int width);
    for (int position = 0; position < width; position++) begin
      if (value[position] !== 1'b0 && value[position] !== 1'b1) begin
        $display("FAIL: bit %0d of %s is %b after reset", position, name, value[position]);
        unknown = unknown + 1;
        break;
      end
    end
  endtask

  task automatic check_outputs;
    check_output("s_a_tready", s_a_tready, 1);
    check_output("s_b_tready", s_b_tready, 1);
    check_output("m_mod_tvalid", m_mod_tvalid, 1);
    check_output("m_mod_tdata", m_mod_tdata, 1);
    check_output("m_mod_tlast", m_mod_tlast, 1);
    check_output("m_mod_tuser", m_mod_tuser, 1);
    check_output("m_axi_awid", m_axi_awid, 4);
    check_output("m_axi_awaddr", m_axi_awaddr, 64);
    check_output("m_axi_awlen", m_axi_awlen, 8);
    check_output("m_axi_awsize", m_axi_awsize, 3);
    check_output("m_axi_awburst", m_axi_awburst, 2);
    check_output("m_axi_awcache", m_axi_awcache, 4);
    check_output("m_axi_awprot", m_axi_awprot, 3);
    check_output("m_axi_awvalid", m_axi_awvalid, 1);
    check_output("m_axi_wdata", m_axi_wdata, 64);
    check_output("m_axi_wstrb", m_axi_wstrb, 8);
    check_output("m_axi_wlast", m_axi_wlast, 1);
    check_output("m_axi_wvalid", m_axi_wvalid, 1);
    check_output("m_axi_bready", m_axi_bready, 1);
    check_output("m_axi_arid", m_axi_arid, 4);
    check_output("m_axi_araddr", m_axi_araddr, 64);
    check_output("m_axi_arlen", m_axi_arlen, 8);
    check_output("m_axi_arsize", m_axi_arsize, 3);
    check_output("m_axi_arburst", m_axi_arburst, 2);
    check_output("m_axi_arcache", m_axi_arcache, 4);
    check_output("m_axi_arprot", m_axi_arprot, 3);
    check_output("m_axi_arvalid", m_axi_arvalid, 1);
    check_output("m_axi_rready", m_axi_rready, 1);
    check_output("apb_prdata", apb_prdata, 32);
    check_output("apb_pready", apb_pready, 1);
    check_output("apb_pslverr", apb_pslverr, 1);
    check_output("irq", irq, 1);
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    unknown = 0;
    {s_a_tvalid, s_a_tdata, s_a_tuser, s_b_tvalid, s_b_tdata, s_b_tuser} = '0;
    m_mod_tready = 1'b0;
    {m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid} = '0;
    {m_axi_arready, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rvalid} = '0;
    {apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} = '0;

    // Hold reset from unknown state
    $display("gate reset: %0d clocks in reset", RESET_CLOCKS);
    repeat (RESET_CLOCKS) @(posedge clk);
    #1 rst_n = 1'b1;

    // Check the outputs in the clocks after reset
    $display("gate reset: checking every output for %0d clocks", CHECK_CLOCKS);
    repeat (CHECK_CLOCKS) begin
      @(negedge clk);
      if (unknown == 0) begin
        check_outputs();
      end
    end

    if (unknown == 0) begin
      $display("PASS: every output of rsc_top is known after reset");
    end else begin
      $display("FAIL: %0d outputs unknown after reset", unknown);
    end
    $finish;
  end

endmodule
