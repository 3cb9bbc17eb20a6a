// RAM wrapper testbench

module rsc_ram_tb #(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1
);

  // Single-port mappings, then at two steps a clock the dual-port ones, the extrinsic array and
  // the dual-port macro model
  localparam int unsigned SINGLE_ENVS = 7;
  localparam int unsigned NUM_ENVS = (STEPS > 1) ? SINGLE_ENVS + 5 : SINGLE_ENVS;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  int unsigned seed = 1;
  int unsigned cycles;
  logic [NUM_ENVS-1:0] done;
  int unsigned errors[NUM_ENVS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One environment per mapping
  rsc_ram_env #(
      .LABEL("flops"),
      .DEPTH(40),
      .WIDTH(10)
  ) u_flops (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0])
  );

  rsc_ram_env #(
      .LABEL ("one_macro"),
      .DEPTH (1024),
      .WIDTH (15),
      .MACROS(1)
  ) u_one_macro (
      .clk   (clk),
      .seed  (seed + 1),
      .done  (done[1]),
      .errors(errors[1])
  );

  rsc_ram_env #(
      .LABEL ("tiled"),
      .DEPTH (2048),
      .WIDTH (70),
      .LANES (2),
      .MACROS(10)
  ) u_tiled (
      .clk   (clk),
      .seed  (seed + 2),
      .done  (done[2]),
      .errors(errors[2])
  );

  rsc_ram_env #(
      .LABEL ("macro_tail"),
      .DEPTH (2049),
      .WIDTH (6),
      .MACROS(2)
  ) u_macro_tail (
      .clk   (clk),
      .seed  (seed + 3),
      .done  (done[3]),
      .errors(errors[3])
  );

  rsc_ram_env #(
      .LABEL ("lane_pairs"),
      .DEPTH (1025),
      .WIDTH (12),
      .LANES (2),
      .MACROS(1)
  ) u_lane_pairs (
      .clk   (clk),
      .seed  (seed + 4),
      .done  (done[4]),
      .errors(errors[4])
  );

  // Decision memory bank, one macro and a flop parity column
  rsc_ram_env #(
      .LABEL  ("parity_column"),
      .DEPTH  (33),
      .WIDTH  (64),
      .MAPPING("macro"),
      .MACROS (1)
  ) u_parity_column (
      .clk   (clk),
      .seed  (seed + 5),
      .done  (done[5]),
      .errors(errors[5])
  );

  rsc_ram_env #(
      .LABEL  ("lane_column"),
      .DEPTH  (33),
      .WIDTH  (64),
      .LANES  (2),
      .MAPPING("macro"),
      .MACROS (1)
  ) u_lane_column (
      .clk   (clk),
      .seed  (seed + 6),
      .done  (done[6]),
      .errors(errors[6])
  );

  if (STEPS > 1) begin : g_dual
    rsc_ram_dual_env #(
        .LABEL("dual_flops"),
        .DEPTH(40),
        .WIDTH(10),
        .LANES(2)
    ) u_dual_flops (
        .clk   (clk),
        .seed  (seed + 7),
        .done  (done[7]),
        .errors(errors[7])
    );

    // Bank of the large build's extrinsic arrays and frame buffers, one macro and a flop row
    rsc_ram_dual_env #(
        .LABEL ("dual_tail"),
        .DEPTH (1025),
        .WIDTH (12),
        .LANES (2),
        .MACROS(1)
    ) u_dual_tail (
        .clk   (clk),
        .seed  (seed + 8),
        .done  (done[8]),
        .errors(errors[8])
    );

    rsc_ram_dual_env #(
        .LABEL ("dual_rows"),
        .DEPTH (2050),
        .WIDTH (6),
        .MACROS(2)
    ) u_dual_rows (
        .clk   (clk),
        .seed  (seed + 9),
        .done  (done[9]),
        .errors(errors[9])
    );

    rsc_ext_mem_env #(
        .LABEL ("ext_mem"),
        .S     (S),
        .DEPTH (1025),
        .MACROS(S)
    ) u_ext_mem (
        .clk   (clk),
        .seed  (seed + 10),
        .done  (done[10]),
        .errors(errors[10])
    );

    rsc_sram_2p_env u_model_conflicts (
        .clk   (clk),
        .seed  (seed + 11),
        .done  (done[11]),
        .errors(errors[11])
    );
  end

  // Stop a hung run
  initial cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int unsigned total;

    void'($value$plusargs("seed=%d", seed));
    $display("rsc_ram_tb: S = %0d, STEPS = %0d, seed %0d", S, STEPS, seed);
    wait (&done);

    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS rsc_ram_tb after %0d cycles", cycles);
    end else begin
      $display("FAIL rsc_ram_tb: %0d errors", total);
    end
    $finish;
  end

endmodule
