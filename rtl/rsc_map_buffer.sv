// Max-log-MAP step buffer

module rsc_map_buffer #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned ADDRESS_W = $clog2(DEPTH)
) (
    input logic clk,

    input logic write,
    input logic [ADDRESS_W-1:0] write_address,
    input logic [WIDTH-1:0] write_data,
    input logic [ADDRESS_W-1:0] read_address,
    output logic [WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] entry[DEPTH];

  always_ff @(posedge clk) begin
    if (write) begin
      entry[write_address] <= write_data;
    end
  end

  assign read_data = entry[read_address];

endmodule
