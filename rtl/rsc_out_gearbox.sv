// Outer result gearbox of one lane

module rsc_out_gearbox
  import rsc_pkg::*;
#(
    parameter int unsigned STEPS = 1,
    parameter int unsigned DEC_DEPTH = 33,
    localparam int unsigned WORD_W = EXT_OFF_W - 1,
    localparam int unsigned DEC_ADDR_W = (DEC_DEPTH > 1) ? $clog2(DEC_DEPTH) : 1,
    localparam int unsigned BIT_W = $clog2(DEC_WORD_W)
) (
    input logic clk,
    input logic rst_n,

    // Half control
    input  logic                 start,
    input  logic                 kill,
    input  logic [HALF_ID_W-1:0] half_id,
    output logic                 done,

    // Engine results, result 0 of a clock first
    input logic [STEPS-1:0]                 res_valid,
    input logic [STEPS-1:0][SISO_TAG_W-1:0] res_tag,
    input llr_t [STEPS-1:0]                 res_ext_a,
    input llr_t [STEPS-1:0]                 res_ext_b,
    input logic [STEPS-1:0]                 res_hard_m,

    // Own E_o2i bank, one word per port
    output logic [STEPS-1:0]                 o2i_req,
    output logic [STEPS-1:0][    WORD_W-1:0] o2i_addr,
    output logic [STEPS-1:0][EXT_PAIR_W-1:0] o2i_wdata,
    output logic [STEPS-1:0][EXT_PAIR_W-1:0] o2i_wmask,

    // Own decision bank
    output logic                  dec_req,
    output logic [DEC_ADDR_W-1:0] dec_addr,
    output logic [DEC_WORD_W-1:0] dec_wdata
);

  localparam int unsigned VALUES = 2 * STEPS + 1;
  localparam int unsigned VALUE_W = $clog2(VALUES + 1);
  localparam logic [EXT_PAIR_W-1:0] MASK_LOW = {{LLR_W{1'b0}}, {LLR_W{1'b1}}};
  localparam logic [EXT_PAIR_W-1:0] MASK_BOTH = '1;

  // Take results of this half
  logic running;
  logic [STEPS-1:0] r_valid;
  logic [STEPS-1:0] r_own_a;
  logic [STEPS-1:0] r_own_b;
  logic [STEPS-1:0] r_info;
  logic [STEPS-1:0] r_final;
  outer_tag_t [STEPS-1:0] res_fields;
  llr_t [STEPS-1:0] r_ext_a;
  llr_t [STEPS-1:0] r_ext_b;
  logic [STEPS-1:0] r_hard;
  logic [STEPS-1:0] unused_tag;

  always_comb begin
    for (int i = 0; i < STEPS; i++) begin
      res_fields[i] = res_tag[i];
      unused_tag[i] = ^res_fields[i].spare;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      r_valid <= '0;
    end else begin
      for (int i = 0; i < STEPS; i++) begin
        r_valid[i] <= running && !kill && res_valid[i] && res_fields[i].half_id == half_id;
      end
      if (kill || done) begin
        running <= 1'b0;
      end else if (start) begin
        running <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STEPS; i++) begin
      r_own_a[i] <= res_fields[i].own_a;
      r_own_b[i] <= res_fields[i].own_b;
      r_info[i]  <= res_fields[i].info;
      r_final[i] <= res_fields[i].final_step;
    end
    r_ext_a <= res_ext_a;
    r_ext_b <= res_ext_b;
    r_hard  <= res_hard_m;
  end

  // Line up the pending value and the owned extrinsics of the clock
  logic pending;
  llr_t pending_value;
  logic [EXT_OFF_W-1:0] position;
  llr_t [VALUES-1:0] values;
  logic [VALUE_W-1:0] value_count;
  logic [VALUE_W-1:0] new_count;
  logic flush;

  always_comb begin
    values      = '0;
    value_count = '0;
    if (pending) begin
      values[0]   = pending_value;
      value_count = VALUE_W'(1);
    end
    for (int i = 0; i < STEPS; i++) begin
      if (r_valid[i] && r_own_a[i]) begin
        values[value_count] = r_ext_a[i];
        value_count         = value_count + 1'b1;
      end
      if (r_valid[i] && r_own_b[i]) begin
        values[value_count] = r_ext_b[i];
        value_count         = value_count + 1'b1;
      end
    end
    new_count = value_count - VALUE_W'(pending);
  end

  // Write the whole words, port A first, and a lone pending value after the last owned step
  always_comb begin
    for (int p = 0; p < STEPS; p++) begin
      o2i_addr[p]  = WORD_W'(position >> 1) + WORD_W'(p);
      o2i_req[p]   = 32'(value_count) >= 2 * p + 2;
      o2i_wdata[p] = {values[2*p+1], values[2*p]};
      o2i_wmask[p] = o2i_req[p] ? MASK_BOTH : '0;
    end
    if (value_count < VALUE_W'(2) && flush && pending) begin
      o2i_req[0]   = 1'b1;
      o2i_wdata[0] = {llr_t'(0), pending_value};
      o2i_wmask[0] = MASK_LOW;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending  <= 1'b0;
      position <= '0;
    end else if (start) begin
      pending  <= 1'b0;
      position <= '0;
    end else if (|r_valid) begin
      position <= position + EXT_OFF_W'(new_count);
      pending  <= value_count[0];
    end
  end

  always_ff @(posedge clk) begin
    if (new_count != '0) begin
      pending_value <= values[value_count-1'b1];
    end
  end

  // Collect info-bit decisions into whole words
  logic [DEC_WORD_W-1:0] bits;
  logic [BIT_W-1:0] bit_count;
  logic [DEC_ADDR_W-1:0] word;
  logic [DEC_WORD_W-1:0] bits_next;
  logic [DEC_WORD_W-1:0] bits_carry;
  logic [BIT_W:0] bit_end;
  logic word_full;

  always_comb begin
    bits_next  = bits;
    bits_carry = '0;
    bit_end    = (BIT_W + 1)'(bit_count);
    for (int i = 0; i < STEPS; i++) begin
      if (r_valid[i] && r_info[i]) begin
        if (bit_end < (BIT_W + 1)'(DEC_WORD_W)) begin
          bits_next[bit_end[BIT_W-1:0]] = r_hard[i];
        end else begin
          bits_carry[bit_end[BIT_W-1:0]] = r_hard[i];
        end
        bit_end = bit_end + 1'b1;
      end
    end
    word_full = bit_end >= (BIT_W + 1)'(DEC_WORD_W);
  end

  always_comb begin
    dec_req   = 1'b0;
    dec_addr  = word;
    dec_wdata = bits_next;
    if (word_full) begin
      dec_req = 1'b1;
    end else if (flush && bit_count != '0) begin
      dec_req   = 1'b1;
      dec_wdata = bits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits      <= '0;
      bit_count <= '0;
      word      <= '0;
    end else if (start) begin
      bits      <= '0;
      bit_count <= '0;
      word      <= '0;
    end else begin
      bit_count <= bit_end[BIT_W-1:0];
      if (word_full) begin
        bits <= bits_carry;
        word <= word + 1'b1;
      end else begin
        bits <= bits_next;
      end
    end
  end

  // Write the partial words one clock after the last owned step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush <= 1'b0;
      done  <= 1'b0;
    end else begin
      flush <= |(r_valid & r_final) && !kill;
      done  <= flush && !kill;
    end
  end

endmodule
