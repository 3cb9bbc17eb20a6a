// Modulator stream sink

module rsc_tb_mod_sink (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       tvalid,
    output logic       tready,
    input  logic [0:0] tdata,
    input  logic       tlast,
    input  logic [0:0] tuser
);

  // Received bits and frame boundaries
  bit bits[$];
  int unsigned frame_end[$];
  bit frame_error[$];
  longint unsigned last_cycle[$];
  int unsigned ready_pct;
  int unsigned errors;
  longint unsigned cycle;

  logic held;
  logic [2:0] held_payload;

  initial begin
    tready = 1'b0;
    ready_pct = 80;
    void'($value$plusargs("mod_ready_pct=%d", ready_pct));
    errors = 0;
    cycle  = 0;
  end

  function automatic int unsigned frames();
    return frame_end.size();
  endfunction

  function automatic int unsigned frame_start(int unsigned index);
    return (index == 0) ? 0 : frame_end[index-1];
  endfunction

  function automatic int unsigned frame_length(int unsigned index);
    return frame_end[index] - frame_start(index);
  endfunction

  function automatic bit frame_bit(int unsigned index, int unsigned position);
    return bits[frame_start(index)+position];
  endfunction

  function automatic void clear();
    bits.delete();
    frame_end.delete();
    frame_error.delete();
    last_cycle.delete();
  endfunction

  // Accept and record
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      if (tvalid && tready) begin
        bits.push_back(tdata[0]);
        if (tlast) begin
          frame_end.push_back(bits.size());
          frame_error.push_back(tuser[0]);
          last_cycle.push_back(cycle);
        end
      end
      tready <= ($urandom_range(99) < ready_pct);
    end
  end

  // Check the stream protocol
  always @(posedge clk) begin
    if (rst_n) begin
      if (held && (!tvalid || {tdata, tlast, tuser} != held_payload)) begin
        $display("FAIL sink: beat dropped or changed before tready");
        errors++;
      end
      if ($isunknown(tvalid)) begin
        $display("FAIL sink: tvalid unknown");
        errors++;
      end
    end
    held <= rst_n && tvalid && !tready;
    held_payload <= {tdata, tlast, tuser};
  end

endmodule
