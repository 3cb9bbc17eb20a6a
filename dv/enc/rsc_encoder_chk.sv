// Encoder checks

module rsc_encoder_chk
  import rsc_pkg::*;
#(
    parameter int unsigned WORD_W = 8,
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic           job_start,
    input logic           job_stop,
    input logic           job_done,
    input logic [N_W-1:0] n,

    input logic                  req_valid,
    input logic                  req_ready,
    input logic [AXI_ADDR_W-1:0] req_addr,
    input logic [           3:0] req_len,
    input logic                  data_valid,
    input logic                  data_last,
    input logic                  bus_err,
    input logic [           3:0] reader_level,

    input logic              wr_req,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_req,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              outer_done,
    input logic [       2:0] inner_level,

    input logic m_mod_tvalid,
    input logic m_mod_tready,
    input logic m_mod_tdata,
    input logic m_mod_tlast,
    input logic m_mod_tuser
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned READER_DEPTH = 8;
  localparam int unsigned INNER_DEPTH = 4;
  localparam int unsigned MAX_BURSTS = 2;

  logic                         running;
  logic                         rst_q;
  int unsigned                  bursts;
  int unsigned                  words_written;
  int unsigned                  beats;
  logic        [AXI_ADDR_W+3:0] req_payload_q;
  logic        [           2:0] mod_payload_q;

  // Track the job, bursts in flight, buffer words and frame beats
  always_ff @(posedge clk) begin
    rst_q         <= rst_n;
    req_payload_q <= {req_addr, req_len};
    mod_payload_q <= {m_mod_tdata, m_mod_tlast, m_mod_tuser};
    if (!rst_n) begin
      running       <= 1'b0;
      bursts        <= 0;
      words_written <= 0;
      beats         <= 0;
    end else begin
      if (job_start) begin
        running       <= 1'b1;
        words_written <= 0;
      end else if (job_done) begin
        running <= 1'b0;
      end
      if (wr_req) begin
        words_written <= words_written + 1;
      end
      bursts <= bursts + 32'(req_valid && req_ready) - 32'(data_valid && data_last);
      if (m_mod_tvalid && m_mod_tready) begin
        beats <= m_mod_tlast ? 0 : beats + 1;
      end
    end
  end

  // One done per start, and a start only between jobs
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !running);

  a_done_running :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> running);

  // Done only after the reads have drained and the frame has left the port
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> bursts == 0 && !m_mod_tvalid);

  // Read requests stay put until taken, stay inside a 4 KB page and keep two bursts at most
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready && !job_stop && !bus_err
      |=> req_valid && {req_addr, req_len} == req_payload_q);

  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |->
      32'(req_addr[11:0]) + 8 * (32'(req_len) + 1) <= PAGE_BYTES && req_addr[2:0] == '0);

  a_req_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> bursts < MAX_BURSTS);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> bursts != 0);

  // Buffers never overflow
  a_reader_level :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reader_level) <= READER_DEPTH);

  a_inner_level :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inner_level) <= INNER_DEPTH);

  // The single RAM port is written in the fill and read in the frame, never a word not yet written
  a_ram_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_req && rd_req));

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> 32'(wr_addr) == words_written);

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> 32'(rd_addr) < words_written);

  a_fill_complete :
  assert property (@(posedge clk) disable iff (!rst_n) outer_done && !job_stop
      |-> words_written == (32'(n) + WORD_W - 1) / WORD_W);

  // Stream handshake, and a frame that ends without error carries the marker and N bits
  a_mod_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_mod_tvalid && !m_mod_tready
      |=> m_mod_tvalid && {m_mod_tdata, m_mod_tlast, m_mod_tuser} == mod_payload_q);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n) m_mod_tvalid && m_mod_tlast && !m_mod_tuser
      |-> beats + 1 == MARKER_LEN + 32'(n));

  a_user_only_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_mod_tvalid && m_mod_tuser |-> m_mod_tlast);

  // Idle in reset and in the first cycle after it. The first edge is skipped because the outputs
  // hold their random initial values until that edge resets them.
  bit clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  always @(posedge clk) begin
    if (clocked && !rst_q) begin
      a_idle_after_reset : assert (!m_mod_tvalid && !req_valid && !job_done);
    end
  end

endmodule

bind rsc_encoder rsc_encoder_chk #(
    .WORD_W(ILV_WORD_W),
    .ADDR_W(ILV_ADDR_W)
) u_encoder_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_start   (job.start),
    .job_stop    (job.stop),
    .job_done    (job.done),
    .n           (job.slot_der.n),
    .req_valid   (rd.req_valid),
    .req_ready   (rd.req_ready),
    .req_addr    (rd.req_addr),
    .req_len     (rd.req_len),
    .data_valid  (rd.data_valid),
    .data_last   (rd.data_last),
    .bus_err     (bus_err),
    .reader_level(u_reader.level),
    .wr_req      (wr_req),
    .wr_addr     (wr_addr),
    .rd_req      (rd_req),
    .rd_addr     (rd_addr),
    .outer_done  (outer_done),
    .inner_level (u_inner.level),
    .m_mod_tvalid(m_mod_tvalid),
    .m_mod_tready(m_mod_tready),
    .m_mod_tdata (m_mod_tdata[0]),
    .m_mod_tlast (m_mod_tlast),
    .m_mod_tuser (m_mod_tuser[0])
);
