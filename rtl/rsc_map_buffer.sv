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

  // Arrays above this size are not built from flops in the flow
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Split the entries by their upper address bits into as few banks as keep each within the limit
  function automatic int unsigned bank_bits();
    int unsigned bits;

    bits = 0;
    while (WIDTH * (DEPTH >> bits) > FLOP_MAX_BITS && bits + 1 < ADDRESS_W) begin
      bits++;
    end
    return bits;
  endfunction

  localparam int unsigned BANK_W = bank_bits();
  localparam int unsigned BANKS = 1 << BANK_W;
  localparam int unsigned ROW_W = ADDRESS_W - BANK_W;
  localparam int unsigned ROWS = DEPTH >> BANK_W;

  if (BANK_W > 0 && DEPTH != 1 << ADDRESS_W) begin : g_depth_check
    $error("rsc_map_buffer: %0d entries do not split into banks", DEPTH);
  end

  if (BANKS == 1) begin : g_single
    logic [WIDTH-1:0] entry[DEPTH];

    always_ff @(posedge clk) begin
      if (write) begin
        entry[write_address] <= write_data;
      end
    end

    assign read_data = entry[read_address];
  end else begin : g_banked
    logic [BANK_W-1:0] write_bank;
    logic [BANK_W-1:0] read_bank;
    logic [BANKS-1:0][WIDTH-1:0] bank_data;

    assign write_bank = write_address[ADDRESS_W-1:ROW_W];
    assign read_bank  = read_address[ADDRESS_W-1:ROW_W];

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic [WIDTH-1:0] entry[ROWS];

      always_ff @(posedge clk) begin
        if (write && write_bank == BANK_W'(bank)) begin
          entry[write_address[ROW_W-1:0]] <= write_data;
        end
      end

      assign bank_data[bank] = entry[read_address[ROW_W-1:0]];
    end

    assign read_data = bank_data[read_bank];
  end

endmodule
