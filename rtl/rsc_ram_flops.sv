// Flop array behind the RAM wrapper

module rsc_ram_flops #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned PORTS  = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk,
    input  logic [PORTS-1:0]             req,
    input  logic [PORTS-1:0]             we,
    input  logic [PORTS-1:0][ADDR_W-1:0] addr,
    input  logic [PORTS-1:0][ WIDTH-1:0] wdata,
    input  logic [PORTS-1:0][ WIDTH-1:0] wmask,
    output logic [PORTS-1:0][ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Write masked bits, port B after port A
  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (req[p] && we[p]) begin
        for (int b = 0; b < WIDTH; b++) begin
          if (wmask[p][b]) begin
            memory[addr[p]][b] <= wdata[p][b];
          end
        end
      end
    end
  end

  // Read, holding the last word between reads
  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (req[p] && !we[p]) begin
        rdata[p] <= memory[addr[p]];
      end
    end
  end

`ifndef SYNTHESIS
  // Flip one stored bit for parity error injection
  task automatic flip_bit(input int unsigned address, input int unsigned position);
    if (address >= DEPTH || position >= WIDTH) begin
      $fatal(1, "%m: no stored bit %0d of word %0d", position, address);
    end
    memory[address][position] = ~memory[address][position];
  endtask
`endif

endmodule
