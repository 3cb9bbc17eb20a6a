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
  logic [S-1:0][LANE_W-1:0] bank;
  logic [W_W-1:0] offset;

  rsc_tb_clock u_clock (
      .clk  (clk),
      .cycle()
  );

  rsc_qpp_gen #(
      .S(S)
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
    int n;
    int value;
    int unsigned seed;

    errors = 0;
    dir = out_folder();
    seed = plusarg_seed();
    make_vectors("dv/dp/unit_vectors.py qpp", S, seed, dir);
    fd = open_vectors({dir, "/qpp_vectors.txt"}, cases);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int c = 0; c < cases; c++) begin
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

      // Step with random gaps and compare every lane
      bad  = 0;
      for (int j = 0; j < steps; j++) begin
        for (int t = 0; t < S; t++) begin
          int exp_bank;
          int exp_offset;
          void'($fscanf(fd, "%d %d", exp_bank, exp_offset));
          if (int'(bank[t]) != exp_bank || int'(offset) != exp_offset) begin
            bad++;
            if (bad <= 5) begin
              $display("FAIL: case %0d step %0d lane %0d is (%0d, %0d), expected (%0d, %0d)", c, j,
                       t, bank[t], offset, exp_bank, exp_offset);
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
      $display("case %0d: N %0d W %0d, %0d steps of %0d lanes, %0d mismatches", c, n, w, steps, S,
               bad);
    end
    $fclose(fd);

    report_cases(cases, errors);
    $finish;
  end

endmodule
