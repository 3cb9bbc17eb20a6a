// Decode datapath memory checks

module rsc_decoder_chk
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    parameter int unsigned EXT_DEPTH = 1025,
    parameter int unsigned DEC_DEPTH = 33,
    localparam int unsigned LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int unsigned WORD_W = EXT_OFF_W - 1,
    localparam int unsigned DEC_ADDR_W = (DEC_DEPTH > 1) ? $clog2(DEC_DEPTH) : 1,
    localparam int unsigned VALUE_W = $clog2(2 * STEPS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic outer_start,

    // E_o2i: inner reads, outer writes, port A first
    input logic [STEPS-1:0][     S-1:0]                 in_o2i_req,
    input logic [STEPS-1:0][WORD_W-1:0]                 in_o2i_addr,
    input logic [STEPS-1:0][   W_W-1:0]                 in_o2i_offset,
    input logic [STEPS-1:0][     S-1:0]                 out_o2i_req,
    input logic [STEPS-1:0][     S-1:0][    WORD_W-1:0] out_o2i_addr,
    input logic [STEPS-1:0][     S-1:0][EXT_PAIR_W-1:0] out_o2i_wmask,

    // E_o2i in the first inner half of a general code: inner-order writes, then pass reads
    input logic [STEPS-1:0][     S-1:0]                 ord_req,
    input logic [STEPS-1:0][     S-1:0][    WORD_W-1:0] ord_addr,
    input logic [STEPS-1:0][     S-1:0][EXT_PAIR_W-1:0] ord_wmask,
    input logic [STEPS-1:0][     S-1:0]                 pass_o2i_req,
    input logic [STEPS-1:0][WORD_W-1:0]                 pass_o2i_addr,
    input logic [STEPS-1:0][   W_W-1:0]                 pass_o2i_offset,

    // E_i2o: outer reads, inner writes
    input logic [  STEPS-1:0][     S-1:0]                 out_i2o_req,
    input logic [  STEPS-1:0][WORD_W-1:0]                 out_i2o_addr,
    input logic                                           out_i2o_odd,
    input logic [VALUE_W-1:0]                             out_i2o_count,
    input logic [  STEPS-1:0][     S-1:0]                 in_i2o_req,
    input logic [  STEPS-1:0][     S-1:0][    WORD_W-1:0] in_i2o_addr,
    input logic [  STEPS-1:0][     S-1:0][EXT_PAIR_W-1:0] in_i2o_wmask,
    input logic                                           pass_start,
    input logic [  STEPS-1:0][     S-1:0]                 pass_i2o_req,
    input logic [  STEPS-1:0][     S-1:0][    WORD_W-1:0] pass_i2o_addr,
    input logic [  STEPS-1:0][     S-1:0][EXT_PAIR_W-1:0] pass_i2o_wmask,

    // Decision memory
    input logic                                  dec_buffer,
    input logic [         S-1:0]                 dec_wr_req,
    input logic [         S-1:0][DEC_ADDR_W-1:0] dec_wr_addr,
    input logic                                  rd_req,
    input logic                                  rd_both,
    input logic                                  rd_buffer,
    input logic [    LANE_W-1:0]                 rd_bank,
    input logic [DEC_ADDR_W-1:0]                 rd_addr
);

  // One access per bank and port per clock
  for (genvar b = 0; b < S; b++) begin : g_bank
    for (genvar p = 0; p < STEPS; p++) begin : g_port
      a_o2i_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {in_o2i_req[p][b], out_o2i_req[p][b], ord_req[p][b], pass_o2i_req[p][b]}
      ));

      a_i2o_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {out_i2o_req[p][b], in_i2o_req[p][b], pass_i2o_req[p][b]}
      ));
    end

    a_dec_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(dec_wr_req[b] && rd_req && rd_bank == LANE_W'(b) && (rd_both || rd_buffer == dec_buffer)));
  end

  // Two writes to one word of a bank in one clock, which the array merges
  if (STEPS > 1) begin : g_merged
    logic [S-1:0] i2o_merged;
    logic [S-1:0] ord_merged;
    logic [S-1:0] out_merged;

    for (genvar b = 0; b < S; b++) begin : g_bank
      assign i2o_merged[b] = in_i2o_req[0][b] && in_i2o_req[1][b] &&
          in_i2o_addr[0][b] == in_i2o_addr[1][b];
      assign ord_merged[b] = ord_req[0][b] && ord_req[1][b] && ord_addr[0][b] == ord_addr[1][b];
      assign out_merged[b] = out_o2i_req[0][b] && out_o2i_req[1][b] &&
          out_o2i_addr[0][b] == out_o2i_addr[1][b];
    end

    c_i2o_merged_write :
    cover property (@(posedge clk) disable iff (!rst_n) |i2o_merged);

    c_ord_merged_write :
    cover property (@(posedge clk) disable iff (!rst_n) |ord_merged);

    // The outer results of a lane fill two different words of its bank
    a_outer_words_differ :
    assert property (@(posedge clk) disable iff (!rst_n) !(|out_merged));
  end

  // Written-bit shadows, cleared when a job starts
  bit o2i_written[S][EXT_DEPTH][2];
  bit i2o_written[S][EXT_DEPTH][2];
  bit dec_written[2][S][DEC_DEPTH];
  bit dec_half_written[S][DEC_DEPTH];
  bit pass_written[S][EXT_DEPTH][2];
  logic read_unwritten;
  logic two_writers;
  logic pass_twice;

  always @(posedge clk) begin
    read_unwritten = 1'b0;
    two_writers = 1'b0;
    pass_twice = 1'b0;
    if (!rst_n || job_start || pass_start) begin
      pass_written = '{default: '{default: '{default: 1'b0}}};
    end
    if (!rst_n || job_start) begin
      o2i_written = '{default: '{default: '{default: 1'b0}}};
      i2o_written = '{default: '{default: '{default: 1'b0}}};
      dec_written = '{default: '{default: '{default: 1'b0}}};
      dec_half_written = '{default: '{default: 1'b0}};
    end else begin
      if (outer_start) begin
        dec_half_written = '{default: '{default: 1'b0}};
      end
      for (int b = 0; b < S; b++) begin
        // Reads of words this job has not written
        for (int p = 0; p < STEPS; p++) begin
          if (in_o2i_req[p][b] && !o2i_written[b][in_o2i_addr[p]][in_o2i_offset[p][0]]) begin
            read_unwritten = 1'b1;
          end
          for (int h = 0; h < 2; h++) begin
            if (out_i2o_req[p][b] && 2 * p + h >= 32'(out_i2o_odd) &&
                2 * p + h < 32'(out_i2o_odd) + 32'(out_i2o_count) &&
                !i2o_written[b][out_i2o_addr[p]][h]) begin
              read_unwritten = 1'b1;
            end
          end
        end
        for (int p = 0; p < STEPS; p++) begin
          if (pass_o2i_req[p][b] && !o2i_written[b][pass_o2i_addr[p]][pass_o2i_offset[p][0]]) begin
            read_unwritten = 1'b1;
          end
        end
        if (rd_req && rd_bank == LANE_W'(b)) begin
          if (!dec_written[rd_buffer][b][rd_addr]) read_unwritten = 1'b1;
          if (rd_both && !dec_written[!rd_buffer][b][rd_addr]) read_unwritten = 1'b1;
        end

        // Record writes
        for (int lane = 0; lane < 2; lane++) begin
          for (int p = 0; p < STEPS; p++) begin
            if (out_o2i_req[p][b] && out_o2i_wmask[p][b][lane*LLR_W]) begin
              o2i_written[b][out_o2i_addr[p][b]][lane] = 1'b1;
            end
            if (in_i2o_req[p][b] && in_i2o_wmask[p][b][lane*LLR_W]) begin
              i2o_written[b][in_i2o_addr[p][b]][lane] = 1'b1;
            end
            if (ord_req[p][b] && ord_wmask[p][b][lane*LLR_W]) begin
              o2i_written[b][ord_addr[p][b]][lane] = 1'b1;
            end
          end
          for (int p = 0; p < STEPS; p++) begin
            if (pass_i2o_req[p][b] && pass_i2o_wmask[p][b][lane*LLR_W]) begin
              if (pass_written[b][pass_i2o_addr[p][b]][lane]) pass_twice = 1'b1;
              pass_written[b][pass_i2o_addr[p][b]][lane] = 1'b1;
              i2o_written[b][pass_i2o_addr[p][b]][lane]  = 1'b1;
            end
          end
        end
        if (dec_wr_req[b]) begin
          if (dec_half_written[b][dec_wr_addr[b]]) two_writers = 1'b1;
          dec_half_written[b][dec_wr_addr[b]] = 1'b1;
          dec_written[dec_buffer][b][dec_wr_addr[b]] = 1'b1;
        end
      end
    end
  end

  a_no_unwritten_read :
  assert property (@(posedge clk) disable iff (!rst_n) !read_unwritten);

  a_one_writer_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) !two_writers);

  // Every E_i2o value is written once by a correction pass
  a_pass_writes_once :
  assert property (@(posedge clk) disable iff (!rst_n) !pass_twice);

endmodule

bind rsc_decoder rsc_decoder_chk #(
    .S        (S),
    .STEPS    (STEPS),
    .EXT_DEPTH(EXT_DEPTH),
    .DEC_DEPTH(DEC_DEPTH)
) u_decoder_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job.start),
    .outer_start    (outer_start),
    .in_o2i_req     (in_o2i_req),
    .in_o2i_addr    (in_o2i_addr),
    .in_o2i_offset  (u_inner.qpp_offset),
    .out_o2i_req    (out_o2i_req),
    .out_o2i_addr   (out_o2i_addr),
    .out_o2i_wmask  (out_o2i_wmask),
    .ord_req        (ord_req),
    .ord_addr       (ord_addr),
    .ord_wmask      (ord_wmask),
    .pass_o2i_req   (pass_o2i_req),
    .pass_o2i_addr  (pass_o2i_addr),
    .pass_o2i_offset(u_correct.step_position),
    .out_i2o_req    (out_i2o_req),
    .out_i2o_addr   (out_i2o_addr),
    .out_i2o_odd    (u_outer_reader.offset[0]),
    .out_i2o_count  (u_outer_reader.count),
    .in_i2o_req     (in_i2o_req),
    .in_i2o_addr    (in_i2o_addr),
    .in_i2o_wmask   (in_i2o_wmask),
    .pass_start     (u_correct.pass_go),
    .pass_i2o_req   (pass_i2o_req),
    .pass_i2o_addr  (pass_i2o_addr),
    .pass_i2o_wmask (pass_i2o_wmask),
    .dec_buffer     (dec_buffer),
    .dec_wr_req     (dec_wr_req),
    .dec_wr_addr    (dec_wr_addr),
    .rd_req         (rd_req),
    .rd_both        (rd_both),
    .rd_buffer      (rd_buffer),
    .rd_bank        (rd_bank),
    .rd_addr        (rd_addr)
);
