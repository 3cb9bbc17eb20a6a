// Max-log-MAP window bank

module rsc_map_window_bank
  import rsc_pkg::*;
(
    input logic clk,

    input logic [MAP_BANK_W-1:0] role,
    input logic [MAP_OFFSET_W-1:0] offset,
    input logic write,
    input map_step_t write_step,
    output map_step_t read_step
);

  localparam logic [MAP_BANK_W-1:0] ROLE_WRITE = '0;

  // Address the bank in step order for writes and forward reads, reversed for backward reads
  logic [MAP_OFFSET_W-1:0] address;

  assign address = role[0] ? ~offset : offset;

  map_step_t entry[MAP_WINDOW];

  always_ff @(posedge clk) begin
    if (write && role == ROLE_WRITE) begin
      entry[address] <= write_step;
    end
  end

  assign read_step = entry[address];

endmodule
