// QPP bank conflict checks

module rsc_qpp_gen_fchk
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       load,
    input logic                       active,
    input logic [  S-1:0][LANE_W-1:0] bank,
    input logic [W_W-1:0]             offset,
    input logic [W_W-1:0]             w
);

  // Compare every lane pair
  logic distinct;

  always_comb begin
    distinct = 1'b1;
    for (int i = 0; i < S; i++) begin
      for (int j = i + 1; j < S; j++) begin
        if (bank[i] == bank[j]) distinct = 1'b0;
      end
    end
  end

  // Keep the segment length of the last load, firmware may commit a new slot while the lanes idle
  logic [W_W-1:0] loaded_w;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_w <= '0;
    end else if (load) begin
      loaded_w <= w;
    end
  end

`ifdef FORMAL
  f_banks_distinct :
  assert property (@(posedge clk) !rst_n || !active || distinct);

  f_offset_in_segment :
  assert property (@(posedge clk) !rst_n || !active || offset < loaded_w);
`else
  a_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> distinct)
  else $error("QPP lanes share a bank");

  a_offset_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> offset < loaded_w)
  else $error("QPP offset %0d not below W = %0d", offset, loaded_w);
`endif

endmodule

bind rsc_qpp_gen rsc_qpp_gen_fchk #(
    .S(S)
) u_qpp_gen_fchk (
    .clk   (clk),
    .rst_n (rst_n),
    .load  (load),
    .active(active),
    .bank  (bank),
    .offset(offset),
    .w     (w)
);
