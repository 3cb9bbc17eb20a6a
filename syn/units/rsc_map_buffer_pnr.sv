// Max-log-MAP buffer layout top

module rsc_map_buffer_pnr
  import rsc_pkg::*;
#(
    // Alpha buffer, the widest of the engine's buffers, as the large build takes it
    parameter int unsigned STEPS = 2,
    parameter int unsigned WIDTH = $bits(map_alpha_t),
    localparam int unsigned DEPTH = MAP_WINDOW / STEPS,
    localparam int unsigned ADDRESS_W = $clog2(DEPTH)
) (
    input logic clk,

    input logic write,
    input logic [ADDRESS_W-1:0] write_address,
    input logic [WIDTH-1:0] write_data,
    input logic [ADDRESS_W-1:0] read_address,
    output logic [WIDTH-1:0] read_data
);

  rsc_map_buffer #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk          (clk),
      .write        (write),
      .write_address(write_address),
      .write_data   (write_data),
      .read_address (read_address),
      .read_data    (read_data)
  );

endmodule
