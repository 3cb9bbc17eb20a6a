// roller-sccc top-level testbench

module rsc_tb_top #(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1
);

  import rsc_pkg::*;

  `include "rsc_tb_regs.svh"

  // Clock, reset and time
  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned errors;
  string test_name;
  string out_dir;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic s_a_tvalid;
  logic s_a_tready;
  logic [5:0] s_a_tdata;
  logic [0:0] s_a_tuser;
  logic s_b_tvalid;
  logic s_b_tready;
  logic [5:0] s_b_tdata;
  logic [0:0] s_b_tuser;
  logic m_mod_tvalid;
  logic m_mod_tready;
  logic [0:0] m_mod_tdata;
  logic m_mod_tlast;
  logic [0:0] m_mod_tuser;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [63:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // Design
  rsc_top #(
      .S    (S),
      .STEPS(STEPS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_a_tvalid(s_a_tvalid),
      .s_a_tready(s_a_tready),
      .s_a_tdata(s_a_tdata),
      .s_a_tuser(s_a_tuser),
      .s_b_tvalid(s_b_tvalid),
      .s_b_tready(s_b_tready),
      .s_b_tdata(s_b_tdata),
      .s_b_tuser(s_b_tuser),
      .m_mod_tvalid(m_mod_tvalid),
      .m_mod_tready(m_mod_tready),
      .m_mod_tdata(m_mod_tdata),
      .m_mod_tlast(m_mod_tlast),
      .m_mod_tuser(m_mod_tuser),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // Bus-functional models
  rsc_tb_apb_master apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .prdata(apb_prdata),
      .pready(apb_pready),
      .pslverr(apb_pslverr)
  );

  rsc_tb_axi_mem mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  rsc_tb_sym_source #(
      .NAME("A")
  ) src_a (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_a_tvalid),
      .tready(s_a_tready),
      .tdata(s_a_tdata),
      .tuser(s_a_tuser)
  );

  rsc_tb_sym_source #(
      .NAME("B")
  ) src_b (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_b_tvalid),
      .tready(s_b_tready),
      .tdata(s_b_tdata),
      .tuser(s_b_tuser)
  );

  rsc_tb_mod_sink sink (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(m_mod_tvalid),
      .tready(m_mod_tready),
      .tdata(m_mod_tdata),
      .tlast(m_mod_tlast),
      .tuser(m_mod_tuser)
  );

  `include "rsc_tb_fw.svh"
  `include "rsc_tb_tests.svh"

  // Check the clocks from the last beat of a descriptor read to the first read of ENCODE data
  localparam longint unsigned ENCODE_READ_CLOCKS = 13;
  localparam logic [3:0] ID_DESC_READ = 4'd0;
  localparam logic [3:0] ID_DATA_READ = 4'd1;
  longint unsigned desc_last_cycle;
  bit desc_read_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_read_seen <= 1'b0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == ID_DESC_READ) begin
        desc_last_cycle <= cycle;
        desc_read_seen  <= 1'b1;
      end
      if (desc_read_seen && m_axi_arvalid && m_axi_arid == ID_DATA_READ) begin
        desc_read_seen <= 1'b0;
        if (cycle - desc_last_cycle != ENCODE_READ_CLOCKS) begin
          $display(
              "FAIL first ENCODE data read %0d clocks after the last descriptor beat, expected %0d",
              cycle - desc_last_cycle, ENCODE_READ_CLOCKS);
          errors++;
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("FAIL watchdog: test %s still running after %0d cycles", test_name, max_cycles);
      $fatal(1, "watchdog");
    end
  end

  // Run the selected test
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    max_cycles = 2_000_000;
    seed = 1;
    out_dir = ".";
    test_name = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("test=%s", test_name)) test_name = "missing";
    void'($urandom(seed));
    $display("test %s, S = %0d, seed %0d, vectors in %s", test_name, S, seed, out_dir);

    run_test(test_name);

    finish_test();
  end

endmodule
