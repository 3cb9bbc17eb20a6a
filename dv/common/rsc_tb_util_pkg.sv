// Unit testbench helpers

package rsc_tb_util_pkg;

  // Build name of an engine count, as the vector scripts take it
  function automatic string build_name(int unsigned s);
    return (s == rsc_pkg::S_LARGE) ? "large" : "small";
  endfunction

  // Output folder from +out=, the test stops without it
  function automatic string out_folder();
    string dir;
    if (!$value$plusargs("out=%s", dir)) begin
      $display("FAIL: no +out= folder");
      $finish;
    end
    return dir;
  endfunction

  function automatic int unsigned plusarg_seed();
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    return seed;
  endfunction

  // Run a vector script with the build, seed and folder appended
  function automatic void make_vectors(string script, int unsigned s, int unsigned seed,
                                       string dir);
    string command;
    command = $sformatf("python3 %s --build %s --seed %0d --out %s", script, build_name(s), seed,
                        dir);
    $display("%s", command);
    if ($system(command) != 0) begin
      $display("FAIL: vector generation failed");
      $finish;
    end
  endfunction

  // Open a vector file and read the count on its first line. The message names an input failure
  // in the words the mutant runner looks for, so that a missing file kills no mutant.
  function automatic int open_vectors(string path, output int count);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0 || $fscanf(fd, "%d", count) != 1) begin
      $display("FAIL: cannot open or read %s", path);
      $finish;
    end
    return fd;
  endfunction

  function automatic void report_cases(int cases, int errors);
    if (errors == 0) begin
      $display("PASS: %0d cases", cases);
    end else begin
      $display("FAIL: %0d mismatches", errors);
    end
  endfunction

  // A test runs when the list is "all" or names it among its commas
  function automatic bit selected(string list, string name);
    string item;
    if (list == "all") return 1'b1;
    item = "";
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (item == name) return 1'b1;
        item = "";
      end else begin
        item = {item, string'(list[i])};
      end
    end
    return 1'b0;
  endfunction

  // Interleaver position (f1 x + f2 x^2) mod n of an index taken modulo n
  function automatic int qpp_position(int index, int n, int f1, int f2);
    longint x;
    x = longint'(index) % longint'(n);
    if (x < 0) x += longint'(n);
    return int'((longint'(f1) * x + longint'(f2) * ((x * x) % longint'(n))) % longint'(n));
  endfunction

  // Interleaver start values of a slot, Decoding algorithm document, section Slot derivations
  function automatic rsc_pkg::slot_derived_t qpp_slot_values(int s, int n, int w, int f1, int f2,
                                                             int warmup);
    rsc_pkg::slot_derived_t der;
    int dd;
    der = '0;
    der.n = rsc_pkg::N_W'(n);
    der.w = rsc_pkg::W_W'(w);
    dd = (2 * f2) % n;
    for (int t = 0; t < s; t++) begin
      int p;
      int pi_value;
      int delta;
      p = ((t * w - warmup) % n + n) % n;
      pi_value = qpp_position(p, n, f1, f2);
      delta = int'((longint'(f1) + longint'(f2) * longint'(2 * p + 1)) % longint'(n));
      der.qpp_bank_pi[t] = rsc_pkg::BANK_W'(pi_value / w);
      der.qpp_bank_delta[t] = rsc_pkg::BANK_W'(delta / w);
      if (t == 0) begin
        der.qpp_off_pi = rsc_pkg::W_W'(pi_value % w);
        der.qpp_off_delta = rsc_pkg::W_W'(delta % w);
      end
    end
    der.qpp_bank_dd = rsc_pkg::BANK_W'(dd / w);
    der.qpp_off_dd  = rsc_pkg::W_W'(dd % w);
    return der;
  endfunction

endpackage
