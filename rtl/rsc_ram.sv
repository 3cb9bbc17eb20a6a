// RAM with parity, one or two ports

module rsc_ram #(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned LANES   = 1,
    parameter  int unsigned PORTS   = 1,
    parameter  string       MAPPING = "size",
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [PORTS-1:0]             req,
    input  logic [PORTS-1:0]             we,
    input  logic [PORTS-1:0][ADDR_W-1:0] addr,
    input  logic [PORTS-1:0][ WIDTH-1:0] wdata,
    input  logic [PORTS-1:0][ WIDTH-1:0] wmask,
    output logic [PORTS-1:0][ WIDTH-1:0] rdata,
    output logic [PORTS-1:0]             rvalid,
    output logic [PORTS-1:0][ LANES-1:0] parity_err
);

  // Arrays above this size must be macros in the flow
  localparam int unsigned FLOP_MAX_BITS = 4096;

  localparam int unsigned LANE_W = WIDTH / LANES;
  localparam int unsigned STORE_W = WIDTH + LANES;

  // Map by size, or to macros on request. Arrays over the threshold keep padded columns, because
  // their floorplans place each macro by name, so only an array mapped on request may keep its
  // last bits in a flop column.
  localparam bit BY_SIZE = DEPTH * STORE_W > FLOP_MAX_BITS;
  localparam bit BY_REQUEST = !BY_SIZE && MAPPING == "macro";

  logic [PORTS-1:0][STORE_W-1:0] store_wdata;
  logic [PORTS-1:0][STORE_W-1:0] store_wmask;
  logic [PORTS-1:0][STORE_W-1:0] store_rdata;
  logic [PORTS-1:0][  LANES-1:0] wparity;
  logic [PORTS-1:0][  LANES-1:0] lane_written;

  if (LANES == 0 || WIDTH % LANES != 0) begin : g_bad_lanes
    $error("rsc_ram: WIDTH %0d is not a whole number of %0d parity lanes", WIDTH, LANES);
  end

  if (MAPPING != "size" && MAPPING != "macro") begin : g_bad_mapping
    $error("rsc_ram: unknown MAPPING \"%s\", expected \"size\" or \"macro\"", MAPPING);
  end

  if (PORTS != 1 && PORTS != 2) begin : g_bad_ports
    $error("rsc_ram: %0d ports, expected 1 or 2", PORTS);
  end

  // Even parity per lane, written with any write to the lane
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        wparity[p][l]      = ^wdata[p][l*LANE_W+:LANE_W];
        lane_written[p][l] = |wmask[p][l*LANE_W+:LANE_W];
      end
      store_wdata[p] = {wparity[p], wdata[p]};
      store_wmask[p] = {lane_written[p], wmask[p]};
    end
  end

`ifndef SYNTHESIS
  // Flip one stored bit for parity error injection, data bits first, then one parity bit per lane
  task automatic flip_bit(input int unsigned address, input int unsigned position);
    if (address >= DEPTH || position >= STORE_W) begin
      $fatal(1, "%m: no stored bit %0d of word %0d", position, address);
    end
    g_array.u_array.flip_bit(address, position);
  endtask
`endif

  // Storage
  if (BY_SIZE || BY_REQUEST) begin : g_array
    rsc_ram_macro #(
        .DEPTH      (DEPTH),
        .WIDTH      (STORE_W),
        .PORTS      (PORTS),
        .COLUMN_TAIL(BY_REQUEST)
    ) u_array (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(store_wdata),
        .wmask(store_wmask),
        .rdata(store_rdata)
    );
  end else begin : g_array
    rsc_ram_flops #(
        .DEPTH(DEPTH),
        .WIDTH(STORE_W),
        .PORTS(PORTS)
    ) u_array (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(store_wdata),
        .wmask(store_wmask),
        .rdata(store_rdata)
    );
  end

  // Read data follows each port's request by one clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= '0;
    end else begin
      rvalid <= req & ~we;
    end
  end

  // Pass the read data on. Macro data leaves the macro 7 to 9 ns after the clock at the slow
  // corner, so a user should register rdata and parity_err before any further logic.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rdata[p] = store_rdata[p][WIDTH-1:0];
    end
  end

  // Check parity with the read data
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        parity_err[p][l] = rvalid[p] &&
            (^{store_rdata[p][WIDTH+l], store_rdata[p][l*LANE_W+:LANE_W]});
      end
    end
  end

endmodule
