// APB4 master model

module rsc_tb_apb_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int unsigned READY_TIMEOUT = 256;

  bit busy;
  int unsigned errors;
  int unsigned transfers;
  int unsigned last_wait;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    busy = 1'b0;
    errors = 0;
    transfers = 0;
    last_wait = 0;
  end

  // One transfer, in a class method so that Verilator keeps one copy of it rather than inlining it at
  // every register access of the tests
  class bus_driver;
    // Signals change on the falling edge so that they never race the sampling edge
    task transfer(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                  input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
      int unsigned waited;
      while (busy) @(posedge clk);
      busy = 1'b1;

      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address;
      pwdata = write ? wdata : 32'h0;
      pstrb = write ? strobe : 4'h0;
      pprot = 3'b000;
      @(negedge clk);
      penable = 1'b1;

      waited  = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > READY_TIMEOUT) begin
          $display("FAIL apb: no pready within %0d cycles at 0x%03h", READY_TIMEOUT, address);
          errors++;
          break;
        end
      end while (!pready);

      last_wait = waited;
      rdata = prdata;
      slverr = pslverr;
      transfers++;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      busy = 1'b0;
    endtask
  endclass

  bus_driver driver = new;

  task automatic transfer(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                          input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
    driver.transfer(write, address, wdata, strobe, rdata, slverr);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output bit slverr);
    transfer(1'b0, address, 32'h0, 4'h0, data, slverr);
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    transfer(1'b1, address, data, 4'hf, unused, slverr);
  endtask

  task automatic write_strobe(input logic [11:0] address, input logic [31:0] data, input logic [3:0] strobe,
                              output bit slverr);
    logic [31:0] unused;
    transfer(1'b1, address, data, strobe, unused, slverr);
  endtask

  // Expect an error response on a read or a write
  task automatic expect_slverr(input bit write, input logic [11:0] address, input logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    transfer(write, address, data, 4'hf, rdata, slverr);
    if (!slverr) begin
      $display("FAIL apb: %s at 0x%03h completed without PSLVERR", write ? "write" : "read", address);
      errors++;
    end
  endtask

  // Check the subordinate outputs
  always @(posedge clk) begin
    if (rst_n && psel && penable && $isunknown(pready)) begin
      $display("FAIL apb: pready unknown during access phase at 0x%03h", paddr);
      errors++;
    end
  end

endmodule
