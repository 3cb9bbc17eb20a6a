// QPP generator formal harness

module rsc_qpp_gen_fh
  import rsc_pkg::*;
#(
    parameter int unsigned S = 4,
    parameter int unsigned N = 40,
    parameter int unsigned F1 = 0,
    parameter int unsigned F2 = 0,
    parameter int unsigned STEPS = 1,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1
) (
    input logic           clk,
    input logic           rst_n,
    input logic           load,
    input logic           advance,
    input logic [N_W-1:0] f1,
    input logic [N_W-1:0] f2
);

  localparam int unsigned W = N / S;
  localparam int unsigned WARMUP = TB_DEPTH;
  localparam int unsigned VALUE_W = 2 * $clog2(N) + 3;
  localparam int unsigned PRIMES = 4;

  typedef logic [VALUE_W-1:0] value_t;

  // Odd prime factors of N, zero where there are fewer
  function automatic int unsigned odd_prime(int unsigned rank);
    int unsigned found;
    int unsigned rest;
    found = 0;
    rest  = N;
    while (rest % 2 == 0) rest = rest / 2;
    for (int unsigned p = 3; p <= N; p += 2) begin
      if (rest % p == 0) begin
        if (found == rank) return p;
        found++;
        while (rest % p == 0) rest = rest / p;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned window_start(int unsigned lane);
    return (lane * W + N * ((WARMUP + N - 1) / N) - WARMUP) % N;
  endfunction

  function automatic int unsigned start_square(int unsigned lane);
    return (window_start(lane) * window_start(lane)) % N;
  endfunction

  function automatic int unsigned start_slope(int unsigned lane);
    return (2 * window_start(lane) + 1) % N;
  endfunction

  // Interleaver position from the polynomial, for a square already reduced modulo N
  function automatic value_t qpp(value_t f1_value, value_t f2_value, value_t x, value_t x_square);
    return (f1_value * x + f2_value * x_square) % value_t'(N);
  endfunction

  // Hold reset in the first clock
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Keep f1 and f2 constant for the whole trace
  logic [N_W-1:0] f1_prev;
  logic [N_W-1:0] f2_prev;

  always_ff @(posedge clk) begin
    f1_prev <= f1;
    f2_prev <= f2;
  end

  always_comb begin
    if (started) assume (f1 == f1_prev && f2 == f2_prev);
  end

  // Pick f1 and f2 that make a permutation polynomial of N
  value_t f1_value;
  value_t f2_value;
  logic   polynomial_ok;

  // A zero F1 leaves the coefficients free
  assign f1_value = (F1 == 0) ? value_t'(f1) : value_t'(F1);
  assign f2_value = (F1 == 0) ? value_t'(f2) : value_t'(F2);

  always_comb begin
    polynomial_ok = (f1_value < value_t'(N)) && (f2_value < value_t'(N));
    for (int unsigned rank = 0; rank < PRIMES; rank++) begin
      if (odd_prime(rank) != 0) begin
        polynomial_ok &= (f1_value % value_t'(odd_prime(rank)) != '0);
        polynomial_ok &= (f2_value % value_t'(odd_prime(rank)) == '0);
      end
    end
    if (N % 4 == 0) begin
      polynomial_ok &= f1_value[0] && !f2_value[0];
    end else if (N % 2 == 0) begin
      polynomial_ok &= f1_value[0] ^ f2_value[0];
    end
  end

  always_comb begin
    assume (polynomial_ok);
  end

  // Derive the slot values per lane
  value_t [S-1:0] start_pi;
  value_t [S-1:0] start_delta;
  value_t dd;
  slot_derived_t der;

  always_comb begin
    for (int unsigned t = 0; t < S; t++) begin
      start_pi[t] = qpp(f1_value, f2_value, value_t'(window_start(t)), value_t'(start_square(t)));
      start_delta[t] = (f1_value + f2_value * value_t'(start_slope(t))) % value_t'(N);
    end
    dd = (2 * f2_value) % value_t'(N);

    der = '0;
    der.n = N_W'(N);
    der.w = W_W'(W);
    der.s_divides_n = 1'b1;
    for (int unsigned t = 0; t < S; t++) begin
      der.qpp_bank_pi[t]    = BANK_W'(start_pi[t] / value_t'(W));
      der.qpp_bank_delta[t] = BANK_W'(start_delta[t] / value_t'(W));
    end
    der.qpp_off_pi    = W_W'(start_pi[0] % value_t'(W));
    der.qpp_off_delta = W_W'(start_delta[0] % value_t'(W));
    der.qpp_bank_dd   = BANK_W'(dd / value_t'(W));
    der.qpp_off_dd    = W_W'(dd % value_t'(W));
  end

  // Generator wired as the inner schedule wires it
  logic active;
  logic [STEPS-1:0][S-1:0][LANE_W-1:0] bank;
  logic [STEPS-1:0][W_W-1:0] offset;

  rsc_qpp_gen #(
      .S    (S),
      .STEPS(STEPS)
  ) u_qpp (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (load),
      .advance         (advance),
      .w               (der.w),
      .start_bank_pi   (der.qpp_bank_pi),
      .start_off_pi    (der.qpp_off_pi),
      .start_bank_delta(der.qpp_bank_delta),
      .start_off_delta (der.qpp_off_delta),
      .bank_dd         (der.qpp_bank_dd),
      .off_dd          (der.qpp_off_dd),
      .active          (active),
      .bank            (bank),
      .offset          (offset)
  );

  // Check the start derivation
  logic offsets_common;

  always_comb begin
    offsets_common = 1'b1;
    for (int unsigned t = 0; t < S; t++) begin
      offsets_common &= (start_pi[t] % value_t'(W)) == (start_pi[0] % value_t'(W));
      offsets_common &= (start_delta[t] % value_t'(W)) == (start_delta[0] % value_t'(W));
    end
  end

  f_offsets_common :
  assert property (@(posedge clk) offsets_common);

endmodule
