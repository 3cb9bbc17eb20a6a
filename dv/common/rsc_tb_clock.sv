// Testbench clock and watchdog

module rsc_tb_clock #(
    parameter longint unsigned MAX_CYCLES = 1_000_000
) (
    output logic clk,
    output longint unsigned cycle
);

  initial begin
    clk = 1'b0;
    cycle = 0;
  end

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
