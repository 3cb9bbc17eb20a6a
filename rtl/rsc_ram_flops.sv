// Flop array behind the RAM wrapper

module rsc_ram_flops #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Write masked bits
  always_ff @(posedge clk) begin
    if (req && we) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (wmask[b]) begin
          memory[addr][b] <= wdata[b];
        end
      end
    end
  end

  // Read, holding the last word between reads
  always_ff @(posedge clk) begin
    if (req && !we) begin
      rdata <= memory[addr];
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
