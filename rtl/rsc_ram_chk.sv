// RAM wrapper checks

module rsc_ram_chk #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned LANES  = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wmask,
    input logic              rvalid,
    input logic [ LANES-1:0] parity_err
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

  // Requests are known outside reset
  assert property (@(posedge clk) rst_n |-> !$isunknown(req))
  else $error("%m: req unknown");

  assert property (@(posedge clk) rst_n && req |-> !$isunknown({we, addr}))
  else $error("%m: we or addr unknown");

  // Address within the array
  assert property (@(posedge clk) rst_n && req |-> 32'(addr) < DEPTH)
  else $error("%m: address %0d past depth %0d", addr, DEPTH);

  // A partial lane write would leave its parity bit stale
  assert property (@(posedge clk) rst_n && req && we |-> whole_lanes(wmask))
  else $error("%m: write mask %b splits a parity lane", wmask);

  // Errors come only with read data
  assert property (@(posedge clk) parity_err != '0 |-> rvalid)
  else $error("%m: parity error without read data");

endmodule

bind rsc_ram rsc_ram_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .LANES(LANES)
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
