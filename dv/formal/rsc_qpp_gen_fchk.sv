// QPP bank conflict checks

module rsc_qpp_gen_fchk
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  load,
    input logic                                  active,
    input logic [STEPS-1:0][  S-1:0][LANE_W-1:0] bank,
    input logic [STEPS-1:0][W_W-1:0]             offset,
    input logic [  W_W-1:0]                      w
);

  // Keep the segment length of the last load, firmware may commit a new slot while the lanes idle
  logic [W_W-1:0] loaded_w;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_w <= '0;
    end else if (load) begin
      loaded_w <= w;
    end
  end

  // Compare every lane pair of each step, and the offsets of the steps
  logic distinct;
  logic in_segment;
  logic offsets_apart;

  always_comb begin
    distinct = 1'b1;
    in_segment = 1'b1;
    offsets_apart = 1'b1;
    for (int k = 0; k < STEPS; k++) begin
      in_segment &= offset[k] < loaded_w;
      for (int i = 0; i < S; i++) begin
        for (int j = i + 1; j < S; j++) begin
          if (bank[k][i] == bank[k][j]) distinct = 1'b0;
        end
      end
      for (int m = k + 1; m < STEPS; m++) begin
        if (offset[k] == offset[m]) offsets_apart = 1'b0;
      end
    end
  end

`ifdef FORMAL
  f_banks_distinct :
  assert property (@(posedge clk) !rst_n || !active || distinct);

  f_offset_in_segment :
  assert property (@(posedge clk) !rst_n || !active || in_segment);

  f_offsets_apart :
  assert property (@(posedge clk) !rst_n || !active || offsets_apart);
`else
  a_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> distinct)
  else $error("QPP lanes share a bank");

  a_offset_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> in_segment)
  else $error("QPP offset not below W = %0d", loaded_w);

  a_offsets_apart :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> offsets_apart)
  else $error("QPP steps of one clock share an offset");
`endif

endmodule

bind rsc_qpp_gen rsc_qpp_gen_fchk #(
    .S    (S),
    .STEPS(STEPS)
) u_qpp_gen_fchk (
    .clk   (clk),
    .rst_n (rst_n),
    .load  (load),
    .active(active),
    .bank  (bank),
    .offset(offset),
    .w     (w)
);
