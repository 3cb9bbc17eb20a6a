// QPP generator testbench

module rsc_qpp_tb;
  import rsc_pkg::*;
  import rsc_tb_util_pkg::*;

  parameter int unsigned S = 8;
  parameter int unsigned STEPS = 1;

  localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1;

  logic clk;
  logic rst_n = 1'b0;
  logic load = 1'b0;
  logic advance = 1'b0;
  logic [W_W-1:0] w;
  logic [S_MAX-1:0][BANK_W-1:0] start_bank_pi;
  logic [W_W-1:0] start_off_pi;
  logic [S_MAX-1:0][BANK_W-1:0] start_bank_delta;
  logic [W_W-1:0] start_off_delta;
  logic [BANK_W-1:0] bank_dd;
  logic [W_W-1:0] off_dd;
  logic active;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] bank;
  logic [STEPS-1:0][W_W-1:0] offset;

  rsc_tb_clock u_clock (
      .clk  (clk),
      .cycle()
  );

  rsc_qpp_gen #(
      .S    (S),
      .STEPS(STEPS)
  ) dut (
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

  initial begin
    string dir;
    int fd;
    int cases;
    int errors;
    int steps;
    int clocks;
    int n;
    int value;
    int unsigned seed;

    errors = 0;
    dir = out_folder();
    seed = plusarg_seed();
    make_vectors((STEPS > 1) ? "dv/dp/unit_vectors.py qpp --cases 24" : "dv/dp/unit_vectors.py qpp",
                 S, seed, dir);
    fd = open_vectors({dir, "/qpp_vectors.txt"}, cases);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cs = 0; cs < cases; cs++) begin
      int bad;

      // Load the lane start values
      start_bank_pi = '0;
      start_bank_delta = '0;
      void'($fscanf(fd, "%d", value));
      w = W_W'(value);
      void'($fscanf(fd, "%d %d", n, steps));
      void'($fscanf(fd, "%d", value));
      start_off_pi = W_W'(value);
      void'($fscanf(fd, "%d", value));
      start_off_delta = W_W'(value);
      void'($fscanf(fd, "%d", value));
      bank_dd = BANK_W'(value);
      void'($fscanf(fd, "%d", value));
      off_dd = W_W'(value);
      for (int t = 0; t < S; t++) begin
        void'($fscanf(fd, "%d", value));
        start_bank_pi[t] = BANK_W'(value);
      end
      for (int t = 0; t < S; t++) begin
        void'($fscanf(fd, "%d", value));
        start_bank_delta[t] = BANK_W'(value);
      end
      @(negedge clk);
      load = 1'b1;
      @(negedge clk);
      load = 1'b0;

      // Step with random gaps and compare every lane of every step
      bad = 0;
      clocks = (steps + STEPS - 1) / STEPS;
      for (int c = 0; c < clocks; c++) begin
        for (int k = 0; k < STEPS && c * STEPS + k < steps; k++) begin
          for (int t = 0; t < S; t++) begin
            int exp_bank;
            int exp_offset;
            void'($fscanf(fd, "%d %d", exp_bank, exp_offset));
            if (int'(bank[k][t]) != exp_bank || int'(offset[k]) != exp_offset) begin
              bad++;
              if (bad <= 5) begin
                $display("FAIL: case %0d position %0d lane %0d is (%0d, %0d), expected (%0d, %0d)",
                         cs, c * STEPS + k, t, bank[k][t], offset[k], exp_bank, exp_offset);
              end
            end
          end
        end
        while ($urandom_range(3) == 0) @(negedge clk);
        advance = 1'b1;
        @(negedge clk);
        advance = 1'b0;
      end
      errors += bad;
      repeat (2) @(negedge clk);
      $display("case %0d: N %0d W %0d, %0d positions of %0d lanes at %0d a clock, %0d mismatches",
               cs, n, w, steps, S, STEPS, bad);
    end
    $fclose(fd);

    report_cases(cases, errors);
    $finish;
  end

endmodule
