// QPP generator layout top

module rsc_qpp_gen_pnr
  import rsc_pkg::*;
#(
    parameter  int unsigned S      = S_LARGE,
    parameter  int unsigned STEPS  = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      load,
    input  logic                                      advance,
    input  logic [   W_W-1:0]                         w,
    input  logic [ S_MAX-1:0][BANK_W-1:0]             start_bank_pi,
    input  logic [   W_W-1:0]                         start_off_pi,
    input  logic [ S_MAX-1:0][BANK_W-1:0]             start_bank_delta,
    input  logic [   W_W-1:0]                         start_off_delta,
    input  logic [BANK_W-1:0]                         bank_dd,
    input  logic [   W_W-1:0]                         off_dd,
    output logic                                      active,
    output logic [ STEPS-1:0][     S-1:0][LANE_W-1:0] bank,
    output logic [ STEPS-1:0][   W_W-1:0]             offset
);

  rsc_qpp_gen #(
      .S    (S),
      .STEPS(STEPS)
  ) u_qpp_gen (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (load),
      .advance         (advance),
      .w               (w),
      .start_bank_pi   (start_bank_pi),
      .start_off_pi    (start_off_pi),
      .start_bank_delta(start_bank_delta),
      .start_off_delta (start_off_delta),
      .bank_dd         (bank_dd),
      .off_dd          (off_dd),
      .active          (active),
      .bank            (bank),
      .offset          (offset)
  );

endmodule
