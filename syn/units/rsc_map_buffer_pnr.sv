// Max-log-MAP window buffer layout top

module rsc_map_buffer_pnr
  import rsc_pkg::*;
#(
    // Alpha buffer, the wider of the engine's two
    parameter int unsigned WIDTH = $bits(map_alpha_t)
) (
    input logic clk,

    input  logic                    reverse,
    input  logic [MAP_OFFSET_W-1:0] offset,
    input  logic                    write,
    input  logic [       WIDTH-1:0] write_data,
    output logic [       WIDTH-1:0] read_data
);

  rsc_map_buffer #(
      .WIDTH(WIDTH)
  ) u_buffer (
      .clk       (clk),
      .reverse   (reverse),
      .offset    (offset),
      .write     (write),
      .write_data(write_data),
      .read_data (read_data)
  );

endmodule
