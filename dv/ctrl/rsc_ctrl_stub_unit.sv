// Stub decoder or encoder for the control-path testbench

module rsc_ctrl_stub_unit
  import rsc_pkg::*;
#(
    parameter bit ENCODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,

    rsc_job_if.unit      job,
    rsc_axi_rd_if.client rd,
    rsc_axi_wr_if.client wr
);

  typedef enum int {
    U_IDLE,
    U_BUSY,
    U_DATA,
    U_DRAIN
  } unit_state_e;

  // Settings for the next job
  int unsigned duration;
  int unsigned bursts;
  int unsigned burst_beats;
  status_e status;
  int unsigned iters;
  int unsigned corrected;
  int unsigned parity_at;
  mem_id_e parity_mem;
  logic [AXI_ADDR_W-1:0] parity_addr;

  // Observations
  int unsigned starts;
  int unsigned dones;
  int unsigned errors;
  longint unsigned start_cycle;
  longint unsigned stop_cycle;
  longint unsigned parity_cycle;
  longint unsigned data_cycle;
  rsc_pkg::slot_cfg_t start_cfg;
  logic [GEN_W-1:0] start_generation;
  crc_cols_t start_crc_cols;
  frame_rec_t start_frame;
  logic [AXI_ADDR_W-1:0] start_out_addr;
  logic [AXI_ADDR_W-1:0] start_in_addr;
  logic [ITER_W-1:0] start_max_iter;

  unit_state_e state;
  int unsigned count;
  int unsigned issued;
  int unsigned pending;
  int unsigned beat;
  bit stopped;
  bit parity;
  bit bus_err;
  axi_resp_e err_resp;
  logic [AXI_ADDR_W-1:0] err_addr;
  logic [AXI_ADDR_W-1:0] base;
  logic [AXI_ADDR_W-1:0] burst_addr_q[$];
  int unsigned data_q[$];

  initial begin
    duration = 20;
    bursts = 2;
    burst_beats = 16;
    status = ST_OK;
    iters = 3;
    corrected = 11;
    parity_at = 0;
    parity_mem = MEM_FRAME;
    parity_addr = '0;
    starts = 0;
    dones = 0;
    errors = 0;
  end

  function automatic logic [AXI_ADDR_W-1:0] burst_addr(int unsigned index);
    return base + AXI_ADDR_W'(index * burst_beats * 8);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      state <= U_IDLE;
      job.done <= 1'b0;
      job.done_status <= ST_OK;
      job.done_iters <= '0;
      job.done_corrected <= '0;
      job.done_err_mem <= MEM_FRAME;
      job.done_err_resp <= AXI_RESP_OKAY;
      job.done_err_addr <= '0;
      rd.req_valid <= 1'b0;
      rd.req_addr <= '0;
      rd.req_len <= '0;
      rd.data_ready <= 1'b0;
      wr.req_valid <= 1'b0;
      wr.req_addr <= '0;
      wr.req_len <= '0;
      wr.data_valid <= 1'b0;
      wr.data <= '0;
      wr.data_strb <= '0;
      wr.data_last <= 1'b0;
      pending = 0;
      beat = 0;
      burst_addr_q.delete();
      data_q.delete();
    end else begin
      job.done <= 1'b0;
      rd.data_ready <= 1'b1;

      // The shared CRC matrix holds still from start until done
      if (state != U_IDLE && job.crc_cols != start_crc_cols) begin
        $display("FAIL stub: CRC matrix changed during a job at cycle %0d", cycle);
        errors++;
      end

      // Watch the stop request
      if (state != U_IDLE && job.stop && !stopped) begin
        stopped = 1'b1;
        stop_cycle = cycle;
      end

      // Collect read data
      if (rd.data_valid && rd.data_ready) begin
        if (rd.data_err && !bus_err) begin
          bus_err  = 1'b1;
          err_resp = rd.data_resp;
          err_addr = burst_addr_q[0];
        end
        if (rd.data_last) begin
          void'(burst_addr_q.pop_front());
          pending--;
        end
      end

      // Collect write responses
      if (wr.rsp_valid) begin
        if (wr.rsp_err && !bus_err) begin
          bus_err  = 1'b1;
          err_resp = wr.rsp_resp;
          err_addr = burst_addr_q[0];
        end
        void'(burst_addr_q.pop_front());
        pending--;
      end

      // Send write beats of granted bursts
      if (wr.data_valid && wr.data_ready) begin
        if (wr.data_last) begin
          void'(data_q.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      if (data_q.size() != 0) begin
        wr.data_valid <= 1'b1;
        wr.data <= {32'(starts), 16'(data_q[0]), 16'(beat)};
        wr.data_strb <= '1;
        wr.data_last <= (beat == burst_beats - 1);
      end else begin
        wr.data_valid <= 1'b0;
        wr.data_last  <= 1'b0;
      end

      // Request handshakes
      if (rd.req_valid && rd.req_ready) begin
        rd.req_valid <= 1'b0;
      end
      if (wr.req_valid && wr.req_ready) begin
        wr.req_valid <= 1'b0;
        data_q.push_back(issued - 1);
      end

      case (state)
        U_IDLE: begin
          if (job.start) begin
            starts++;
            start_cycle = cycle;
            start_cfg = job.slot_cfg;
            start_generation = job.slot_der.generation;
            start_crc_cols = job.crc_cols;
            start_frame = job.frame;
            start_out_addr = job.out_addr;
            start_in_addr = job.in_addr;
            start_max_iter = job.max_iter;
            base = ENCODER ? job.in_addr : job.out_addr;
            count = 0;
            issued = 0;
            stopped = 1'b0;
            parity = 1'b0;
            bus_err = 1'b0;
            if (job.stop) begin
              $display("FAIL stub: stop asserted with start");
              errors++;
            end
            state <= U_BUSY;
          end
        end

        U_BUSY: begin
          count++;
          if (stopped) begin
            state <= U_DRAIN;
          end else if (parity_at != 0 && count == parity_at) begin
            parity = 1'b1;
            parity_cycle = cycle;
            state <= U_DRAIN;
          end else if (count >= duration) begin
            data_cycle = cycle;
            state <= U_DATA;
          end
        end

        // Issue bursts until done, stopped or failed
        U_DATA: begin
          if (!(rd.req_valid || wr.req_valid)) begin
            if (stopped || bus_err || issued == bursts) begin
              state <= U_DRAIN;
            end else if (ENCODER) begin
              rd.req_valid <= 1'b1;
              rd.req_addr  <= burst_addr(issued);
              rd.req_len   <= 4'(burst_beats - 1);
              burst_addr_q.push_back(burst_addr(issued));
              pending++;
              issued++;
            end else begin
              wr.req_valid <= 1'b1;
              wr.req_addr  <= burst_addr(issued);
              wr.req_len   <= 4'(burst_beats - 1);
              burst_addr_q.push_back(burst_addr(issued));
              pending++;
              issued++;
            end
          end
        end

        // Finish once every transfer has drained
        U_DRAIN: begin
          if (pending == 0 && !rd.req_valid && !wr.req_valid && data_q.size() == 0) begin
            dones++;
            job.done <= 1'b1;
            job.done_iters <= ITER_W'(iters);
            job.done_corrected <= corrected;
            job.done_err_resp <= err_resp;
            job.done_err_mem <= parity_mem;
            if (bus_err) begin
              job.done_status   <= ST_BUS_ERR;
              job.done_err_addr <= err_addr;
            end else if (parity) begin
              job.done_status   <= ST_PARITY;
              job.done_err_addr <= parity_addr;
            end else begin
              job.done_status   <= status;
              job.done_err_addr <= '0;
            end
            state <= U_IDLE;
          end
        end

        default: state <= U_IDLE;
      endcase
    end
  end

endmodule
