// CRC unit testbench

module rsc_crc_tb;
  import rsc_pkg::*;
  import rsc_tb_util_pkg::*;

  parameter int unsigned S = 8;
  parameter int unsigned STEPS = 1;

  localparam int unsigned BITS_W = $clog2(DEC_WORD_W + 1);

  logic clk;
  logic rst_n = 1'b0;
  logic init = 1'b0;
  logic valid = 1'b0;
  logic [DEC_WORD_W-1:0] data;
  logic [BITS_W-1:0] bits;
  crc_len_e crc_len;
  logic [CRC_COLS-1:0][CRC_MAX_W-1:0] cols;
  logic [CRC_MAX_W-1:0] crc;

  rsc_tb_clock u_clock (
      .clk  (clk),
      .cycle()
  );

  rsc_crc64 dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .init   (init),
      .valid  (valid),
      .data   (data),
      .bits   (bits),
      .crc_len(crc_len),
      .cols   (cols),
      .crc    (crc)
  );

  initial begin
    string dir;
    int fd;
    int cases;
    int errors;
    int unsigned seed;

    errors = 0;
    dir = out_folder();
    seed = plusarg_seed();
    make_vectors("dv/dp/unit_vectors.py crc --cases 24", S, seed, dir);
    fd = open_vectors({dir, "/crc_vectors.txt"}, cases);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int c = 0; c < cases; c++) begin
      int length;
      int k;
      int words;
      int unsigned poly;
      int unsigned expected;
      logic [63:0] word;
      int count;

      void'($fscanf(fd, "%d %d %d %d %d", length, k, words, poly, expected));
      crc_len = (length == 16) ? CRC_16 : (length == 24) ? CRC_24 : CRC_32;
      for (int i = 0; i < CRC_COLS; i++) begin
        void'($fscanf(fd, "%h", cols[i]));
      end
      @(negedge clk);
      init = 1'b1;
      @(negedge clk);
      init = 1'b0;

      // Feed the words with random gaps
      for (int i = 0; i < words; i++) begin
        void'($fscanf(fd, "%h %d", word, count));
        while ($urandom_range(3) == 0) @(negedge clk);
        data  = word;
        bits  = BITS_W'(count);
        valid = 1'b1;
        @(negedge clk);
        valid = 1'b0;
        data  = 'x;
      end
      if (crc != CRC_MAX_W'(expected)) begin
        errors++;
        $display("FAIL: case %0d CRC-%0d poly %h K %0d gives %h, expected %h", c, length, poly, k,
                 crc, expected);
      end else begin
        $display("case %0d: CRC-%0d poly %h K %0d register %h", c, length, poly, k, crc);
      end
    end
    $fclose(fd);

    report_cases(cases, errors);
    $finish;
  end

endmodule
