// Extrinsic and decision monitor of the decoder

module rsc_tb_ext_mon
  import rsc_pkg::*;
#(
    parameter int unsigned S = 8,
    parameter int unsigned STEPS = 1,
    parameter int unsigned WORD_W = 12,
    parameter int unsigned DEC_ADDR_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Job port
    input logic                       job_start,
    input logic                       job_done,
    input status_e                    done_status,
    input logic      [    ITER_W-1:0] done_iters,
    input logic      [          31:0] done_corrected,
    input logic      [AXI_ADDR_W-1:0] out_addr,
    input slot_cfg_t                  slot_cfg,
    input logic      [       W_W-1:0] w,
    input trellis_t                   trellis_outer,
    input trellis_t                   trellis_inner,
    input logic      [    ITER_W-1:0] max_iter,
    input logic      [           1:0] stop_mask,

    // Half boundaries
    input logic inner_start,
    input logic inner_done,
    input logic outer_start,
    input logic pass_start,

    // Extrinsic writes of each step, the first step of a clock at index 0, and decision writes
    input logic [STEPS-1:0][S-1:0]                 i2o_req,
    input logic [STEPS-1:0][S-1:0]                 i2o_we,
    input logic [STEPS-1:0][S-1:0][    WORD_W-1:0] i2o_addr,
    input logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wdata,
    input logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] i2o_wmask,
    input logic [STEPS-1:0][S-1:0]                 o2i_req,
    input logic [STEPS-1:0][S-1:0]                 o2i_we,
    input logic [STEPS-1:0][S-1:0][    WORD_W-1:0] o2i_addr,
    input logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_wdata,
    input logic [STEPS-1:0][S-1:0][EXT_PAIR_W-1:0] o2i_wmask,
    input logic [S-1:0]                 dec_wr_req,
    input logic [S-1:0][DEC_ADDR_W-1:0] dec_wr_addr,
    input logic [S-1:0][DEC_WORD_W-1:0] dec_wr_data,

    // Channel LLR reads of each port
    input logic [STEPS-1:0]                 llr_rd_en,
    input logic [STEPS-1:0][       W_W-1:0] llr_rd_offset,
    input logic [STEPS-1:0]                 llr_rd_valid,
    input llr_t [STEPS-1:0][         S-1:0] llr_rd_llr
);

  localparam int unsigned DEC_WORDS = 1 << DEC_ADDR_W;
  localparam int UNWRITTEN = -128;
  localparam int unsigned SHOWN = 5;

  int unsigned errors = 0;
  int unsigned jobs_checked = 0;
  int unsigned halves_checked = 0;
  string out_dir = ".";

  // Expected traces written with the vectors, by output address
  string trace_of[longint unsigned];
  bit trace_used[longint unsigned];

  // State of the job in flight, read by tests
  bit busy = 1'b0;
  int unsigned serial = 0;
  int unsigned inner_halves = 0;
  int unsigned outer_halves = 0;
  bit in_inner = 1'b0;
  bit in_outer = 1'b0;
  longint unsigned half_cycle = 0;
  longint unsigned cycle = 0;

  // Shadows of the half in progress
  byte shadow_i2o[N_MAX];
  byte shadow_o2i[N_MAX];
  logic [DEC_WORD_W-1:0] shadow_dec[S][DEC_WORDS];
  bit dec_seen[S][DEC_WORDS];
  byte chan_seen[N_MAX];
  bit chan_read[N_MAX];
  int unsigned chan_conflicts;

  // Completed halves of the job, by iteration
  byte hist_i2o[int][];
  byte hist_o2i[int][];
  bit hist_dec[int][];
  bit hist_dec_seen[int][];

  // Job fields latched at the start
  longint unsigned job_addr;
  slot_cfg_t job_cfg;
  int unsigned job_w;
  int unsigned job_n;
  trellis_t job_outer;
  trellis_t job_inner;
  int unsigned job_max_iter;
  int unsigned job_stop;

  logic [1:0][STEPS-1:0] read_pending;
  logic [1:0][STEPS-1:0][W_W-1:0] read_offset;

  function automatic void fail(string message);
    errors++;
    $display("FAIL [%0d] extrinsic monitor: %s", cycle, message);
  endfunction

  function automatic void note(string message);
    $display("[%0d] extrinsic monitor: %s", cycle, message);
  endfunction

  // Register the model's trace of the decode job that writes to this address
  function automatic void expect_trace(longint unsigned address, string folder);
    trace_of[address]   = folder;
    trace_used[address] = 1'b0;
  endfunction

  // Final count, called by the testbench's verdict
  function automatic int unsigned finish();
    foreach (trace_used[address])
    if (!trace_used[address]) fail($sformatf("no decode ran for the trace in %s", trace_of[address]));
    note($sformatf("%0d decode jobs and %0d halves compared with the model", jobs_checked, halves_checked));
    return errors;
  endfunction

  function automatic int unsigned info_length(slot_cfg_t cfg);
    case (cfg.crc_len)
      CRC_16:  return int'(cfg.k) - 16;
      CRC_24:  return int'(cfg.k) - 24;
      CRC_32:  return int'(cfg.k) - 32;
      default: return int'(cfg.k);
    endcase
  endfunction

  initial void'($value$plusargs("out=%s", out_dir));

  always @(posedge clk) cycle <= cycle + 1;

  // Follow the job and its halves
  always @(posedge clk) begin
    if (!rst_n) begin
      if (busy) note($sformatf("job %0d dropped by reset", serial));
      busy = 1'b0;
      in_inner = 1'b0;
      in_outer = 1'b0;
      read_pending = '0;
    end else begin
      if (job_start) start_job();

      // Channel LLRs as the decoder reads them, on every port
      for (int p = 0; p < STEPS; p++) begin
        if (busy && read_pending[1][p] && llr_rd_valid[p]) begin
          for (int b = 0; b < S; b++) begin
            automatic int index = b * job_w + int'(read_offset[1][p]);
            if (index < int'(job_n)) begin
              if (chan_read[index] && chan_seen[index] != byte'(llr_rd_llr[p][b])) chan_conflicts++;
              chan_seen[index] = byte'(llr_rd_llr[p][b]);
              chan_read[index] = 1'b1;
            end
          end
        end
      end
      read_pending = {read_pending[0], llr_rd_en};
      read_offset  = {read_offset[0], llr_rd_offset};

      // Take the extrinsic writes of a clock in step order, so the later step wins a lane written by both, as in
      // the merged port A write of the array
      if (busy) begin
        for (int p = 0; p < STEPS; p++) begin
          for (int b = 0; b < S; b++) begin
            for (int lane = 0; lane < 2; lane++) begin
              automatic int index = b * job_w + 2 * int'(i2o_addr[p][b]) + lane;
              if (i2o_req[p][b] && i2o_we[p][b] && i2o_wmask[p][b][lane*LLR_W] && index < N_MAX)
                shadow_i2o[index] = byte'($signed(i2o_wdata[p][b][lane*LLR_W+:LLR_W]));
              index = b * job_w + 2 * int'(o2i_addr[p][b]) + lane;
              if (o2i_req[p][b] && o2i_we[p][b] && o2i_wmask[p][b][lane*LLR_W] && index < N_MAX)
                shadow_o2i[index] = byte'($signed(o2i_wdata[p][b][lane*LLR_W+:LLR_W]));
            end
          end
        end
        for (int b = 0; b < S; b++) begin
          if (dec_wr_req[b]) begin
            shadow_dec[b][dec_wr_addr[b]] = dec_wr_data[b];
            dec_seen[b][dec_wr_addr[b]]   = 1'b1;
          end
        end
      end

      // Half boundaries
      if (busy && inner_start) begin
        foreach (shadow_i2o[i]) shadow_i2o[i] = byte'(UNWRITTEN);
        in_inner   = 1'b1;
        half_cycle = cycle;
      end
      if (busy && inner_done) begin
        inner_halves++;
        hist_i2o[inner_halves] = new[job_n];
        foreach (hist_i2o[inner_halves][i]) hist_i2o[inner_halves][i] = shadow_i2o[i];
        in_inner = 1'b0;
      end
      if (busy && outer_start) begin
        foreach (shadow_o2i[i]) shadow_o2i[i] = byte'(UNWRITTEN);
        foreach (dec_seen[b]) dec_seen[b] = '{default: 1'b0};
        in_outer   = 1'b1;
        half_cycle = cycle;
      end
      if (busy && pass_start) begin
        outer_halves++;
        hist_o2i[outer_halves] = new[job_n];
        foreach (hist_o2i[outer_halves][i]) hist_o2i[outer_halves][i] = shadow_o2i[i];
        save_decisions(outer_halves);
        in_outer = 1'b0;
      end

      if (busy && job_done) finish_job();
    end
  end

  task automatic start_job();
    if (busy) fail($sformatf("job start while job %0d is running", serial));
    serial++;
    busy = 1'b1;
    inner_halves = 0;
    outer_halves = 0;
    in_inner = 1'b0;
    in_outer = 1'b0;
    job_addr = longint'(out_addr);
    job_cfg = slot_cfg;
    job_w = int'(w);
    job_n = int'(w) * S;
    job_outer = trellis_outer;
    job_inner = trellis_inner;
    job_max_iter = int'(max_iter);
    job_stop = int'(stop_mask);
    hist_i2o.delete();
    hist_o2i.delete();
    hist_dec.delete();
    hist_dec_seen.delete();
    chan_read = '{default: 1'b0};
    chan_conflicts = 0;
  endtask

  // Decisions in information-bit order are sorted out at the comparison, which knows each lane's first step
  function automatic void save_decisions(int iteration);
    hist_dec[iteration] = new[S * DEC_WORDS * DEC_WORD_W];
    hist_dec_seen[iteration] = new[S * DEC_WORDS];
    for (int b = 0; b < S; b++) begin
      for (int word = 0; word < int'(DEC_WORDS); word++) begin
        hist_dec_seen[iteration][b*DEC_WORDS+word] = dec_seen[b][word];
        for (int bit_index = 0; bit_index < DEC_WORD_W; bit_index++)
        hist_dec[iteration][(b*DEC_WORDS+word)*DEC_WORD_W+bit_index] = shadow_dec[b][word][bit_index];
      end
    end
  endfunction

  // Compare the finished job with the model
  task automatic finish_job();
    string folder;
    bit stopped_early;
    int values[$];
    int model_iters;
    int model_status;
    int model_corrected;
    int own_step[S];
    int last;
    string key;
    int value;
    int fd;

    busy = 1'b0;
    stopped_early = !(done_status inside {ST_OK, ST_CRC_FAIL});
    if (done_status == ST_DESC_ERR || done_status == ST_SYNC_LOST) return;
    if (stopped_early && outer_halves == 0) begin
      note($sformatf("job %0d ended with status %0d before an outer half completed", serial, done_status));
      return;
    end

    // Trace of the vectors, else the model run on the LLRs the decoder read
    if (trace_of.exists(job_addr)) begin
      folder = trace_of[job_addr];
      trace_used[job_addr] = 1'b1;
      note($sformatf("job %0d compared with the trace in %s", serial, folder));
    end else begin
      folder = $sformatf("%s/monitor/job%0d", out_dir, serial);
      if (!run_model(folder)) return;
    end

    // Model results and lane layout
    fd = $fopen({folder, "/trace.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/trace.txt", folder));
      return;
    end
    model_iters = -1;
    while ($fscanf(
        fd, "%s %d", key, value
    ) == 2) begin
      if (key == "iters") model_iters = value;
      else if (key == "status") model_status = value;
      else if (key == "corrected") model_corrected = value;
      else if (key == "n" && value != int'(job_n)) fail($sformatf("N is %0d, the model's %0d", job_n, value));
      else if (key.substr(0, 8) == "own_step_") own_step[key.substr(9, key.len()-1).atoi()] = value;
    end
    $fclose(fd);
    if (model_iters < 0) begin
      fail($sformatf("%s/trace.txt has no iteration count", folder));
      return;
    end

    // Channel LLRs of the vectors against those read
    compare_channel(folder);

    // Every half up to the model's last iteration, or up to the last outer half of a stopped job
    last = stopped_early ? ((int'(outer_halves) < model_iters) ? int'(outer_halves) : model_iters) : model_iters;
    for (int iteration = 1; iteration <= last; iteration++) begin
      compare_half(folder, iteration, 1'b1);
      compare_half(folder, iteration, 1'b0);
      compare_decisions(folder, iteration, own_step);
    end

    // Count, status and corrected bits of a job that ran to its end
    if (!stopped_early) begin
      if (int'(done_iters) != model_iters)
        fail($sformatf("job %0d: iters_used %0d, model %0d", serial, done_iters, model_iters));
      if (int'(outer_halves) != model_iters)
        fail($sformatf("job %0d: %0d outer halves ran, model %0d", serial, outer_halves, model_iters));
      if (int'(done_status) != model_status)
        fail($sformatf("job %0d: status %0d, model %0d", serial, done_status, model_status));
      if (int'(done_corrected) != model_corrected)
        fail($sformatf("job %0d: corrected_bits %0d, model %0d", serial, done_corrected, model_corrected));
    end
    jobs_checked++;
    note($sformatf("job %0d: %0d iterations compared, status %0d, iters_used %0d", serial, last, done_status, done_iters
         ));
  endtask

  // Write the job and the LLRs read, and run the model on them
  function automatic bit run_model(string folder);
    int fd;
    int status;
    int unread = 0;
    void'($system($sformatf("mkdir -p %s", folder)));
    fd = $fopen({folder, "/job.txt"}, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s/job.txt", folder));
      return 1'b0;
    end
    $fdisplay(fd, "s %0d", S);
    $fdisplay(fd, "k %0d", job_cfg.k);
    $fdisplay(fd, "period %0d", job_cfg.punct_period);
    $fdisplay(fd, "mask %0d", job_cfg.punct_mask);
    $fdisplay(fd, "f1 %0d", job_cfg.qpp_f1);
    $fdisplay(fd, "f2 %0d", job_cfg.qpp_f2);
    $fdisplay(fd, "crc_len %0d", job_cfg.crc_len);
    $fdisplay(fd, "crc_poly %0d", job_cfg.crc_poly);
    $fdisplay(fd, "scale %0d", job_cfg.scale);
    $fdisplay(fd, "rule %0d", job_cfg.algorithm);
    $fdisplay(fd, "max_iter %0d", job_max_iter);
    $fdisplay(fd, "stop %0d", job_stop);
    $fdisplay(fd, "outer %h", job_outer);
    $fdisplay(fd, "inner %h", job_inner);
    $fclose(fd);
    fd = $fopen({folder, "/chan_read.txt"}, "w");
    for (int i = 0; i < int'(job_n); i++) begin
      if (!chan_read[i]) unread++;
      $fdisplay(fd, "%0d", chan_read[i] ? int'(chan_seen[i]) : 0);
    end
    $fclose(fd);
    if (unread != 0) fail($sformatf("job %0d: %0d channel LLRs never read", serial, unread));
    if (chan_conflicts != 0)
      fail($sformatf("job %0d: %0d channel LLR reads differ from an earlier read", serial, chan_conflicts));
    status = $system($sformatf("python3 dv/tb/rsc_tb_trace.py %s > %s/model.log 2>&1", folder, folder));
    if (status != 0) begin
      fail($sformatf(
           "job %0d: the model run exited with %0d (%s), see %s/model.log",
           serial,
           status,
           last_line(
               {folder, "/model.log"}
           ),
           folder
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Last line of a log, for the failure message
  function automatic string last_line(string path);
    int fd;
    string line;
    string last = "";
    fd = $fopen(path, "r");
    if (fd == 0) return "no log";
    while ($fgets(line, fd) != 0) if (line.len() > 1) last = line.substr(0, line.len() - 2);
    $fclose(fd);
    return last;
  endfunction

  function automatic void read_ints(string path, output int values[$]);
    int fd;
    int item;
    values.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%d", item) == 1) values.push_back(item);
    $fclose(fd);
  endfunction

  function automatic void compare_channel(string folder);
    int expected[$];
    int bad = 0;
    read_ints({folder, "/chan.txt"}, expected);
    if (expected.size() != job_n) begin
      fail($sformatf("%s/chan.txt has %0d values, N is %0d", folder, expected.size(), job_n));
      return;
    end
    foreach (expected[i]) begin
      if (chan_read[i] && int'(chan_seen[i]) != expected[i]) begin
        bad++;
        if (bad <= SHOWN)
          fail($sformatf(
               "job %0d channel LLR, lane %0d, position %0d: expected %0d, seen %0d",
               serial,
               i / job_w,
               i,
               expected[i],
               chan_seen[i]
               ));
      end
    end
  endfunction

  function automatic void compare_half(string folder, int iteration, bit inner);
    string half = $sformatf("%s half of iteration %0d", inner ? "inner" : "outer", iteration);
    string path = $sformatf("%s/%s_%0d.txt", folder, inner ? "e_i2o" : "e_o2i", iteration);
    int expected[$];
    int bad = 0;
    if (inner ? !hist_i2o.exists(iteration) : !hist_o2i.exists(iteration)) begin
      fail($sformatf("job %0d: the %s never completed", serial, half));
      return;
    end
    read_ints(path, expected);
    if (expected.size() != job_n) begin
      fail($sformatf("%s has %0d values, N is %0d", path, expected.size(), job_n));
      return;
    end
    foreach (expected[i]) begin
      int seen = inner ? int'(hist_i2o[iteration][i]) : int'(hist_o2i[iteration][i]);
      if (seen != expected[i]) begin
        bad++;
        if (bad <= SHOWN)
          fail($sformatf(
               "job %0d %s, lane %0d, position %0d: expected %0d, seen %s",
               serial,
               half,
               i / job_w,
               i,
               expected[i],
               seen == UNWRITTEN ? "nothing" : $sformatf(
                   "%0d", seen
               )
               ));
      end
    end
    if (bad > SHOWN) fail($sformatf("job %0d %s: %0d extrinsics differ", serial, half, bad));
    halves_checked++;
  endfunction

  function automatic void compare_decisions(string folder, int iteration, int own_step[S]);
    string path = $sformatf("%s/dec_%0d.txt", folder, iteration);
    int expected[$];
    int k = int'(job_cfg.k);
    int bad = 0;
    read_ints(path, expected);
    if (expected.size() != k) begin
      fail($sformatf("%s has %0d values, K is %0d", path, expected.size(), k));
      return;
    end
    for (int b = 0; b < S; b++) begin
      int first = (own_step[b] < k) ? own_step[b] : k;
      int next = (b == S - 1) ? k : ((own_step[b+1] < k) ? own_step[b+1] : k);
      for (int i = first; i < next; i++) begin
        int word = b * DEC_WORDS + (i - first) / DEC_WORD_W;
        int seen = hist_dec_seen[iteration][word] ? int'(hist_dec[iteration][word*DEC_WORD_W+(i-first)%DEC_WORD_W]) : -1;
        if (seen != expected[i]) begin
          bad++;
          if (bad <= SHOWN)
            fail($sformatf(
                 "job %0d decisions of iteration %0d, lane %0d, bit %0d: expected %0d, seen %s",
                 serial,
                 iteration,
                 b,
                 i,
                 expected[i],
                 seen < 0 ? "nothing" : $sformatf(
                     "%0d", seen
                 )
                 ));
        end
      end
    end
    if (bad > SHOWN) fail($sformatf("job %0d decisions of iteration %0d: %0d differ", serial, iteration, bad));
  endfunction

endmodule

bind rsc_decoder rsc_tb_ext_mon #(
    .S         (S),
    .STEPS     (STEPS),
    .WORD_W    (WORD_W),
    .DEC_ADDR_W(DEC_ADDR_W)
) u_ext_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job.start),
    .job_done      (job.done),
    .done_status   (job.done_status),
    .done_iters    (job.done_iters),
    .done_corrected(job.done_corrected),
    .out_addr      (job.out_addr),
    .slot_cfg      (job.slot_cfg),
    .w             (job.slot_der.w),
    .trellis_outer (job.trellis_outer),
    .trellis_inner (job.trellis_inner),
    .max_iter      (job.max_iter),
    .stop_mask     (job.stop_mask),
    .inner_start   (inner_start),
    .inner_done    (inner_done),
    .outer_start   (outer_start),
    .pass_start    (pass_start),
    .i2o_req       (i2o_req),
    .i2o_we        (i2o_we),
    .i2o_addr      (i2o_addr),
    .i2o_wdata     (i2o_wdata),
    .i2o_wmask     (i2o_wmask),
    .o2i_req       (o2i_req),
    .o2i_we        (o2i_we),
    .o2i_addr      (o2i_addr),
    .o2i_wdata     (o2i_wdata),
    .o2i_wmask     (o2i_wmask),
    .dec_wr_req    (dec_wr_req),
    .dec_wr_addr   (dec_wr_addr),
    .dec_wr_data   (dec_wr_data),
    .llr_rd_en     (llr.rd_en),
    .llr_rd_offset (llr.rd_offset),
    .llr_rd_valid  (llr.rd_valid),
    .llr_rd_llr    (llr.rd_llr)
);
