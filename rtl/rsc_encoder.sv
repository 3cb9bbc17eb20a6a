// Encoder

module rsc_encoder
  import rsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rsc_job_if.unit      job,
    rsc_axi_rd_if.client rd,

    input logic [MARKER_LEN-1:0] marker,

    output logic       m_mod_tvalid,
    input  logic       m_mod_tready,
    output logic [0:0] m_mod_tdata,
    output logic       m_mod_tlast,
    output logic [0:0] m_mod_tuser
);

  // Interleaver buffer of N_MAX bits in byte words, one parity bit per word
  localparam int unsigned ILV_WORD_W = 8;
  localparam int unsigned ILV_DEPTH = (N_MAX + ILV_WORD_W - 1) / ILV_WORD_W;
  localparam int unsigned ILV_ADDR_W = $clog2(ILV_DEPTH);
  localparam int unsigned WORDS_MAX = (K_MAX + AXI_DATA_W - 1) / AXI_DATA_W;
  localparam int unsigned WORDS_W = $clog2(WORDS_MAX + 1);
  localparam int unsigned WORD_SHIFT = $clog2(AXI_DATA_W);

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_FILL,
    ENC_DRAIN,
    ENC_STREAM,
    ENC_FINISH
  } enc_state_e;

  enc_state_e                  state;
  logic                        stop_seen;
  logic       [MARKER_LEN-1:0] marker_q;

  // Block size
  logic       [       K_W-1:0] crc_bits;
  logic       [       K_W-1:0] data_bits;
  logic       [   WORDS_W-1:0] data_words;

  // Reader
  logic                        word_valid;
  logic                        word_pop;
  logic       [AXI_DATA_W-1:0] word;
  logic                        reader_busy;
  logic                        bus_err;
  axi_resp_e                   bus_err_resp;
  logic       [AXI_ADDR_W-1:0] bus_err_addr;

  // Outer code
  logic                        outer_kill;
  logic                        outer_done;
  logic                        wr_req;
  logic       [ILV_ADDR_W-1:0] wr_addr;
  logic       [ILV_WORD_W-1:0] wr_data;

  // Inner code
  logic                        inner_start;
  logic                        inner_kill;
  logic                        inner_done;
  logic                        rd_req;
  logic       [ILV_ADDR_W-1:0] rd_addr;
  logic                        parity_err;
  logic       [ILV_ADDR_W-1:0] parity_addr;

  // Interleaver buffer
  logic                        ram_req;
  logic       [ILV_ADDR_W-1:0] ram_addr;
  logic       [ILV_WORD_W-1:0] ram_rdata;
  logic                        ram_rvalid;
  logic       [           0:0] ram_parity_err;

  // Data bits without the CRC, read as whole 64-bit words
  always_comb begin
    case (job.slot_cfg.crc_len)
      CRC_16:  crc_bits = K_W'(16);
      CRC_24:  crc_bits = K_W'(24);
      CRC_32:  crc_bits = K_W'(32);
      default: crc_bits = '0;
    endcase
  end

  assign data_bits  = job.slot_cfg.k - crc_bits;
  assign data_words = WORDS_W'((data_bits + K_W'(AXI_DATA_W - 1)) >> WORD_SHIFT);

  rsc_enc_reader #(
      .WORDS_MAX(WORDS_MAX)
  ) u_reader (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (job.start),
      .kill        (job.stop),
      .in_addr     (job.in_addr),
      .words       (data_words),
      .rd          (rd),
      .word_valid  (word_valid),
      .word_pop    (word_pop),
      .word        (word),
      .busy        (reader_busy),
      .bus_err     (bus_err),
      .bus_err_resp(bus_err_resp),
      .bus_err_addr(bus_err_addr)
  );

  assign outer_kill = job.stop || bus_err;

  rsc_enc_outer #(
      .WORD_W(ILV_WORD_W),
      .ADDR_W(ILV_ADDR_W)
  ) u_outer (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (job.start),
      .kill        (outer_kill),
      .data_bits   (data_bits),
      .crc_len     (job.slot_cfg.crc_len),
      .crc_cols    (job.crc_cols),
      .punct_period(job.slot_cfg.punct_period),
      .punct_mask  (job.slot_cfg.punct_mask),
      .trellis     (job.trellis_outer),
      .word_valid  (word_valid),
      .word_pop    (word_pop),
      .word        (word),
      .wr_req      (wr_req),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .done        (outer_done)
  );

  // Writes and reads use the single port in separate phases of the job
  assign ram_req  = wr_req || rd_req;
  assign ram_addr = wr_req ? wr_addr : rd_addr;

  rsc_ram #(
      .DEPTH(ILV_DEPTH),
      .WIDTH(ILV_WORD_W),
      .LANES(1)
  ) u_ilv_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ram_req),
      .we        (wr_req),
      .addr      (ram_addr),
      .wdata     (wr_data),
      .wmask     ('1),
      .rdata     (ram_rdata),
      .rvalid    (ram_rvalid),
      .parity_err(ram_parity_err)
  );

  assign inner_start = (state == ENC_FILL) && outer_done && !job.stop;
  assign inner_kill  = (state == ENC_STREAM) && job.stop;

  rsc_enc_inner #(
      .WORD_W(ILV_WORD_W),
      .ADDR_W(ILV_ADDR_W)
  ) u_inner (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (inner_start),
      .kill         (inner_kill),
      .n            (job.slot_der.n),
      .delta0       (job.slot_der.enc_delta0),
      .dd           (job.slot_der.enc_dd),
      .trellis      (job.trellis_inner),
      .marker       (marker_q),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_data      (ram_rdata),
      .rd_parity_err(ram_parity_err[0]),
      .m_mod_tvalid (m_mod_tvalid),
      .m_mod_tready (m_mod_tready),
      .m_mod_tdata  (m_mod_tdata),
      .m_mod_tlast  (m_mod_tlast),
      .m_mod_tuser  (m_mod_tuser),
      .done         (inner_done),
      .parity_err   (parity_err),
      .parity_addr  (parity_addr)
  );

  // Job sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= ENC_IDLE;
      stop_seen         <= 1'b0;
      marker_q          <= '0;
      job.done          <= 1'b0;
      job.done_status   <= ST_OK;
      job.done_err_resp <= AXI_RESP_OKAY;
      job.done_err_addr <= '0;
    end else begin
      job.done <= 1'b0;
      if (job.stop) begin
        stop_seen <= 1'b1;
      end

      case (state)
        ENC_IDLE: begin
          if (job.start) begin
            stop_seen <= 1'b0;
            marker_q  <= marker;
            state     <= ENC_FILL;
          end
        end

        ENC_FILL: begin
          if (job.stop || bus_err) begin
            state <= ENC_DRAIN;
          end else if (outer_done) begin
            state <= ENC_STREAM;
          end
        end

        // Outstanding reads finish before the job completes
        ENC_DRAIN: begin
          if (!reader_busy) begin
            job.done_status   <= bus_err ? ST_BUS_ERR : ST_ABORTED;
            job.done_err_resp <= bus_err_resp;
            job.done_err_addr <= bus_err_addr;
            state             <= ENC_FINISH;
          end
        end

        // The frame has ended at the port when the inner code reports done
        ENC_STREAM: begin
          if (inner_done) begin
            if (parity_err) begin
              job.done_status <= ST_PARITY;
            end else if (stop_seen || job.stop) begin
              job.done_status <= ST_ABORTED;
            end else begin
              job.done_status <= ST_OK;
            end
            job.done_err_resp <= AXI_RESP_OKAY;
            job.done_err_addr <= AXI_ADDR_W'(parity_addr);
            state             <= ENC_FINISH;
          end
        end

        ENC_FINISH: begin
          job.done <= 1'b1;
          state    <= ENC_IDLE;
        end

        default: state <= ENC_IDLE;
      endcase
    end
  end

  assign job.done_iters     = '0;
  assign job.done_corrected = '0;
  assign job.done_err_mem   = MEM_ENC_ILV;

  // Job fields that only a decode uses
  logic unused_fields;
  assign unused_fields = ^{
    job.slot,
    job.max_iter,
    job.stop_mask,
    job.out_addr,
    job.frame,
    job.slot_der.valid,
    job.slot_der.s_divides_n,
    job.slot_der.generation,
    job.slot_der.w,
    job.slot_der.qpp_off_pi,
    job.slot_der.qpp_off_delta,
    job.slot_der.qpp_off_dd,
    job.slot_der.qpp_bank_pi,
    job.slot_der.qpp_bank_delta,
    job.slot_der.qpp_bank_dd,
    job.slot_der.rd_step,
    job.slot_der.rd_phase,
    job.slot_der.own_step,
    job.slot_cfg.qpp_f1,
    job.slot_cfg.qpp_f2,
    job.slot_cfg.crc_poly,
    job.slot_cfg.scale,
    job.slot_cfg.algorithm,
    ram_rvalid
  };

endmodule
