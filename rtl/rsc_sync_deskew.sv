// Channel deskew buffer

module rsc_sync_deskew
  import rsc_pkg::*;
(
    input  logic                     clk,
    input  logic                     step,
    input  sym_t                     sym_in,
    input  logic    [  DESKEW_W-1:0] delay,
    input  logic                     invert,
    output sym_t    [MARKER_LEN-1:0] window,
    output ch_sym_t                  sym_out
);

  localparam int unsigned LENGTH = DESKEW_MAX + 1;

  sym_t [LENGTH-1:0] line;
  sym_t              tap;

  // Shift one symbol per step, newest at index 0
  always_ff @(posedge clk) begin
    if (step) begin
      line <= {line[LENGTH-2:0], sym_in};
    end
  end

  assign window = line[MARKER_LEN-1:0];

  // Select the delay, only the deskew range is wired
  always_comb begin
    tap = line[DESKEW_MIN];
    for (int d = DESKEW_MIN + 1; d <= DESKEW_MAX; d++) begin
      if (delay == DESKEW_W'(d)) begin
        tap = line[d];
      end
    end
  end

  assign sym_out = invert ? -ch_sym_t'(tap) : ch_sym_t'(tap);

endmodule
