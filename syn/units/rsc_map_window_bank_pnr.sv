// Max-log-MAP window bank layout top

module rsc_map_window_bank_pnr
  import rsc_pkg::*;
(
    input logic clk,

    input  logic      [  MAP_BANK_W-1:0] role,
    input  logic      [MAP_OFFSET_W-1:0] offset,
    input  logic                         write,
    input  map_step_t                    write_step,
    output map_step_t                    read_step
);

  rsc_map_window_bank u_window_bank (
      .clk       (clk),
      .role      (role),
      .offset    (offset),
      .write     (write),
      .write_step(write_step),
      .read_step (read_step)
  );

endmodule
