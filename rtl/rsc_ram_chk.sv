// RAM wrapper checks

module rsc_ram_chk #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned LANES  = 1,
    parameter  int unsigned PORTS  = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [PORTS-1:0]             req,
    input logic [PORTS-1:0]             we,
    input logic [PORTS-1:0][ADDR_W-1:0] addr,
    input logic [PORTS-1:0][ WIDTH-1:0] wmask,
    input logic [PORTS-1:0]             rvalid,
    input logic [PORTS-1:0][ LANES-1:0] parity_err
);

  localparam int unsigned LANE_W = WIDTH / LANES;

  function automatic logic whole_lanes(logic [WIDTH-1:0] mask);
    for (int l = 0; l < LANES; l++) begin
      if (mask[l*LANE_W+:LANE_W] != '0 && mask[l*LANE_W+:LANE_W] != '1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Requests are known outside reset
    assert property (@(posedge clk) rst_n |-> !$isunknown(req[p]))
    else $error("%m: req of port %0d unknown", p);

    assert property (@(posedge clk) rst_n && req[p] |-> !$isunknown({we[p], addr[p]}))
    else $error("%m: we or addr of port %0d unknown", p);

    // Address within the array
    assert property (@(posedge clk) rst_n && req[p] |-> 32'(addr[p]) < DEPTH)
    else $error("%m: port %0d address %0d past depth %0d", p, addr[p], DEPTH);

    // A partial lane write would leave its parity bit stale
    assert property (@(posedge clk) rst_n && req[p] && we[p] |-> whole_lanes(wmask[p]))
    else $error("%m: port %0d write mask %b splits a parity lane", p, wmask[p]);

    // Errors come only with read data
    assert property (@(posedge clk) parity_err[p] != '0 |-> rvalid[p])
    else $error("%m: parity error without read data on port %0d", p);
  end

  // The dual-port macros have no conflict handling, so a word written on one port must not be
  // written or read on the other in the same clock
  if (PORTS == 2) begin : g_conflict
    logic same_word;

    assign same_word = req[0] && req[1] && addr[0] == addr[1];

    assert property (@(posedge clk) rst_n && same_word |-> !(we[0] && we[1]))
    else $error("%m: both ports write word %0d", addr[0]);

    assert property (@(posedge clk) rst_n && same_word |-> we[0] == we[1])
    else $error("%m: word %0d read on one port and written on the other", addr[0]);
  end

endmodule

bind rsc_ram rsc_ram_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .LANES(LANES),
    .PORTS(PORTS)
) u_rsc_ram_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req       (req),
    .we        (we),
    .addr      (addr),
    .wmask     (wmask),
    .rvalid    (rvalid),
    .parity_err(parity_err)
);
