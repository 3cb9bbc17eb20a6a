// Max-log-MAP window buffer

module rsc_map_buffer
  import rsc_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,

    input logic reverse,
    input logic [MAP_OFFSET_W-1:0] offset,
    input logic write,
    input logic [WIDTH-1:0] write_data,
    output logic [WIDTH-1:0] read_data
);

  // Reverse the address order every window, so the entry read for the previous window
  // is the one the current window overwrites in the same clock
  logic [MAP_OFFSET_W-1:0] address;

  assign address = reverse ? ~offset : offset;

  logic [WIDTH-1:0] entry[MAP_WINDOW];

  always_ff @(posedge clk) begin
    if (write) begin
      entry[address] <= write_data;
    end
  end

  assign read_data = entry[address];

endmodule
