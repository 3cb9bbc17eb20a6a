// Encoder interleaver read, inner code and modulator stream

module rsc_enc_inner
  import rsc_pkg::*;
#(
    parameter int unsigned WORD_W = 8,
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                      start,
    input logic                      kill,
    input logic     [       N_W-1:0] n,
    input logic     [       N_W-1:0] delta0,
    input logic     [       N_W-1:0] dd,
    input trellis_t                  trellis,
    input logic     [MARKER_LEN-1:0] marker,

    output logic              rd_req,
    output logic [ADDR_W-1:0] rd_addr,
    input  logic [WORD_W-1:0] rd_data,
    input  logic              rd_parity_err,

    output logic       m_mod_tvalid,
    input  logic       m_mod_tready,
    output logic [0:0] m_mod_tdata,
    output logic       m_mod_tlast,
    output logic [0:0] m_mod_tuser,

    output logic              done,
    output logic              parity_err,
    output logic [ADDR_W-1:0] parity_addr
);

  localparam int unsigned SEL_W = $clog2(WORD_W);
  localparam int unsigned MARKER_W = $clog2(MARKER_LEN + 1);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic              valid;
    logic              marker;
    logic              bit_value;
    logic              last;
    logic [SEL_W-1:0]  sel;
    logic [ADDR_W-1:0] word;
  } token_t;

  typedef struct packed {
    logic data;
    logic last;
    logic user;
  } beat_t;

  localparam beat_t END_BEAT = '{data: 1'b0, last: 1'b1, user: 1'b1};

  // Frame progress
  logic                         active;
  logic                         ending;
  logic                         started;
  logic   [  MARKER_W-1:0]      marker_left;
  logic   [MARKER_LEN-1:0]      marker_shift;
  logic   [       N_W-1:0]      code_left;

  // Interleaver address
  logic   [       N_W-1:0]      pi;
  logic   [       N_W-1:0]      delta;

  // Tables of the inner code per current state
  logic   [     M_MAX-1:0]      sel_table;
  logic   [     M_MAX-1:0]      sel_q;
  logic   [     M_MAX-1:0][1:0] out_table;
  logic   [     M_MAX-1:0][1:0] out_q;
  logic   [   STATE_W-1:0]      state_mask;
  logic   [   STATE_W-1:0]      state_mask_q;
  logic   [   STATE_W-1:0]      state;

  // Pipeline
  logic                         issue;
  logic                         issue_code;
  token_t                       token1;
  token_t                       token2;
  logic   [    WORD_W-1:0]      rdata_q;
  logic                         perr_q;
  logic                         in_bit;
  logic                         shift_bit;
  logic                         code_bit;
  logic                         parity_hit;
  logic                         end_now;
  logic                         push;
  beat_t                        push_beat;

  // Output buffer
  beat_t                        fifo         [FIFO_DEPTH];
  logic   [     PTR_W-1:0]      wr_ptr;
  logic   [     PTR_W-1:0]      rd_ptr;
  logic   [   LEVEL_W-1:0]      level;
  beat_t                        head;
  logic                         pop;
  logic                         held;
  logic                         finished;

  // Sum of two residues modulo N, with one compare
  function automatic logic [N_W-1:0] add_mod(input logic [N_W-1:0] a, input logic [N_W-1:0] b,
                                             input logic [N_W-1:0] modulus);
    logic [N_W:0] sum;
    logic [N_W:0] wrapped;
    sum = {1'b0, a} + {1'b0, b};
    wrapped = sum - {1'b0, modulus};
    return wrapped[N_W] ? sum[N_W-1:0] : wrapped[N_W-1:0];
  endfunction

  // Fields that the job engine checks and the decoder uses
  logic unused_trellis;
  assign unused_trellis = ^{trellis.valid, trellis.tie_pred1};

  // Build the tables for the shift-register numbering
  always_comb begin
    state_mask = STATE_W'((32'(1) << trellis.nu) - 1);
    for (int p = 0; p < M_MAX; p++) begin
      logic [STATE_W-1:0] q0;
      logic pred;
      q0 = STATE_W'(p << 1) & state_mask;
      pred = (trellis.nu != '0) ? p[trellis.nu-1] : 1'b0;
      sel_table[p] = trellis.lab_m[q0|STATE_W'(1)][pred];
      out_table[p][0] = trellis.lab_c[q0][pred][0];
      out_table[p][1] = trellis.lab_c[q0|STATE_W'(1)][pred][0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_q        <= '0;
      out_q        <= '0;
      state_mask_q <= '0;
    end else if (start) begin
      sel_q        <= sel_table;
      out_q        <= out_table;
      state_mask_q <= state_mask;
    end
  end

  // Drive the port from the buffer head
  assign head = fifo[rd_ptr];
  assign m_mod_tvalid = (level != '0);
  assign m_mod_tdata = m_mod_tvalid ? head.data : '0;
  assign m_mod_tlast = m_mod_tvalid && head.last;
  assign m_mod_tuser = m_mod_tvalid ? head.user : '0;
  assign pop = m_mod_tvalid && m_mod_tready;
  assign held = m_mod_tvalid && !m_mod_tready;

  // Issue one beat when the buffer has room for everything in flight
  assign issue = active && !ending && !end_now && ((marker_left != '0) || (code_left != '0)) &&
      ((32'(level) + 32'(token1.valid) + 32'(token2.valid)) < FIFO_DEPTH);
  assign issue_code = issue && (marker_left == '0);

  assign rd_req = issue_code;
  assign rd_addr = ADDR_W'(pi >> SEL_W);

  // Run the inner code on the registered RAM word
  assign in_bit = rdata_q[token2.sel];
  assign shift_bit = (sel_q[state] == in_bit);
  assign code_bit = out_q[state][shift_bit];

  // A parity error or a stop ends the frame
  assign parity_hit = token2.valid && !token2.marker && perr_q;
  assign end_now = active && !ending && (kill || parity_hit);
  assign push = token2.valid && !end_now;
  assign push_beat = '{
          data: token2.marker ? token2.bit_value : code_bit,
          last: token2.last,
          user: 1'b0
      };

  // Finish once the frame has left the buffer
  assign finished = active && ((pop && head.last) || (ending && level == '0));

  // Frame sequence and address generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      ending       <= 1'b0;
      started      <= 1'b0;
      marker_left  <= '0;
      marker_shift <= '0;
      code_left    <= '0;
      pi           <= '0;
      delta        <= '0;
      state        <= '0;
      done         <= 1'b0;
      parity_err   <= 1'b0;
      parity_addr  <= '0;
    end else begin
      done <= finished;

      if (start) begin
        active       <= 1'b1;
        ending       <= 1'b0;
        started      <= 1'b0;
        marker_left  <= MARKER_W'(MARKER_LEN);
        marker_shift <= marker;
        code_left    <= n;
        pi           <= '0;
        delta        <= delta0;
        state        <= '0;
        parity_err   <= 1'b0;
        parity_addr  <= '0;
      end else begin
        if (finished) begin
          active <= 1'b0;
        end
        if (m_mod_tvalid) begin
          started <= 1'b1;
        end

        // Marker first, bit 63 leading
        if (issue && !issue_code) begin
          marker_left  <= marker_left - MARKER_W'(1);
          marker_shift <= marker_shift << 1;
        end

        // Step the permutation by adds and compares only
        if (issue_code) begin
          code_left <= code_left - N_W'(1);
          pi        <= add_mod(pi, delta, n);
          delta     <= add_mod(delta, dd, n);
        end

        // Advance the code state
        if (push && !token2.marker) begin
          state <= ((state << 1) | STATE_W'(shift_bit)) & state_mask_q;
        end

        if (end_now) begin
          ending <= 1'b1;
          if (parity_hit) begin
            parity_err  <= 1'b1;
            parity_addr <= token2.word;
          end
        end
      end
    end
  end

  // Pipeline tokens and the registered RAM word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token1  <= '0;
      token2  <= '0;
      rdata_q <= '0;
      perr_q  <= 1'b0;
    end else begin
      token1 <= '{
          valid: issue,
          marker: !issue_code,
          bit_value: marker_shift[MARKER_LEN-1],
          last: (marker_left == '0) && (code_left == N_W'(1)),
          sel: SEL_W'(pi),
          word: ADDR_W'(pi >> SEL_W)
      };
      token2 <= token1;
      rdata_q <= rd_data;
      perr_q <= token1.valid && !token1.marker && rd_parity_err;
      if (start || end_now) begin
        token1.valid <= 1'b0;
        token2.valid <= 1'b0;
      end
    end
  end

  // Output buffer, cut back at the end of a frame to the beat on the port and an end beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      level  <= '0;
    end else if (start) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      level  <= '0;
    end else if (end_now) begin
      rd_ptr <= '0;
      if (m_mod_tvalid && head.last) begin
        wr_ptr <= PTR_W'(held);
        level  <= LEVEL_W'(held);
      end else if (started || m_mod_tvalid) begin
        wr_ptr <= PTR_W'(held) + PTR_W'(1);
        level  <= LEVEL_W'(held) + LEVEL_W'(1);
      end else begin
        wr_ptr <= '0;
        level  <= '0;
      end
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(push);
      rd_ptr <= rd_ptr + PTR_W'(pop);
      level  <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (end_now) begin
      if (held) begin
        fifo[0] <= head;
        fifo[1] <= END_BEAT;
      end else begin
        fifo[0] <= END_BEAT;
      end
    end else if (push) begin
      fifo[wr_ptr] <= push_beat;
    end
  end

endmodule
