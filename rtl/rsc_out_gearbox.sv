// Outer result gearbox of one lane

module rsc_out_gearbox
  import rsc_pkg::*;
#(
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

    // Engine results
    input logic                  res_valid,
    input logic [SISO_TAG_W-1:0] res_tag,
    input llr_t                  res_ext_a,
    input llr_t                  res_ext_b,
    input logic                  res_hard_m,

    // Own E_o2i bank
    output logic                  o2i_req,
    output logic [    WORD_W-1:0] o2i_addr,
    output logic [EXT_PAIR_W-1:0] o2i_wdata,
    output logic [EXT_PAIR_W-1:0] o2i_wmask,

    // Own decision bank
    output logic                  dec_req,
    output logic [DEC_ADDR_W-1:0] dec_addr,
    output logic [DEC_WORD_W-1:0] dec_wdata
);

  localparam logic [EXT_PAIR_W-1:0] MASK_LOW = {{LLR_W{1'b0}}, {LLR_W{1'b1}}};
  localparam logic [EXT_PAIR_W-1:0] MASK_BOTH = '1;

  // Take results of this half
  logic running;
  logic r_valid;
  logic r_own_a;
  logic r_own_b;
  logic r_info;
  logic r_final;
  outer_tag_t res_fields;
  llr_t r_ext_a;
  llr_t r_ext_b;
  logic r_hard;

  assign res_fields = res_tag;

  logic unused_tag;
  assign unused_tag = ^res_fields.spare;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      r_valid <= running && !kill && res_valid && res_fields.half_id == half_id;
      if (kill || done) begin
        running <= 1'b0;
      end else if (start) begin
        running <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    r_own_a <= res_fields.own_a;
    r_own_b <= res_fields.own_b;
    r_info  <= res_fields.info;
    r_final <= res_fields.final_step;
    r_ext_a <= res_ext_a;
    r_ext_b <= res_ext_b;
    r_hard  <= res_hard_m;
  end

  // Pair owned extrinsics into words of the own bank
  logic pending;
  llr_t pending_value;
  logic [EXT_OFF_W-1:0] position;
  logic [1:0] owned_count;
  llr_t first_value;
  logic flush;

  assign owned_count = 2'(r_own_a) + 2'(r_own_b);
  assign first_value = r_own_a ? r_ext_a : r_ext_b;

  always_comb begin
    o2i_req   = 1'b0;
    o2i_addr  = WORD_W'(position >> 1);
    o2i_wdata = '0;
    o2i_wmask = '0;
    if (r_valid && pending && owned_count != 2'd0) begin
      o2i_req   = 1'b1;
      o2i_wdata = {first_value, pending_value};
      o2i_wmask = MASK_BOTH;
    end else if (r_valid && !pending && owned_count == 2'd2) begin
      o2i_req   = 1'b1;
      o2i_wdata = {r_ext_b, r_ext_a};
      o2i_wmask = MASK_BOTH;
    end else if (flush && pending) begin
      o2i_req   = 1'b1;
      o2i_wdata = {llr_t'(0), pending_value};
      o2i_wmask = MASK_LOW;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending  <= 1'b0;
      position <= '0;
    end else if (start) begin
      pending  <= 1'b0;
      position <= '0;
    end else if (r_valid) begin
      position <= position + EXT_OFF_W'(owned_count);
      if (owned_count == 2'd1) begin
        pending <= !pending;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && owned_count != 2'd0) begin
      pending_value <= (owned_count == 2'd2) ? r_ext_b : first_value;
    end
  end

  // Collect info-bit decisions into whole words
  logic [DEC_WORD_W-1:0] bits;
  logic [BIT_W-1:0] bit_count;
  logic [DEC_ADDR_W-1:0] word;
  logic [DEC_WORD_W-1:0] bits_next;
  logic take;

  assign take = r_valid && r_info;

  always_comb begin
    bits_next = bits;
    bits_next[bit_count] = r_hard;
  end

  always_comb begin
    dec_req   = 1'b0;
    dec_addr  = word;
    dec_wdata = bits_next;
    if (take && bit_count == BIT_W'(DEC_WORD_W - 1)) begin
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
    end else if (take) begin
      bit_count <= bit_count + 1'b1;
      if (bit_count == BIT_W'(DEC_WORD_W - 1)) begin
        bits <= '0;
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
      flush <= r_valid && r_final && !kill;
      done  <= flush && !kill;
    end
  end

endmodule
