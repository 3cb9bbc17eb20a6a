// roller-sccc shared definitions

package rsc_pkg;

  // Build sizes
  localparam int unsigned S_LARGE = 8;
  localparam int unsigned S_SMALL = 2;

  // Code family limits
  localparam int unsigned K_MAX = 8192;
  localparam int unsigned K_MIN = 64;
  localparam int unsigned TAIL_STEPS = 4;
  localparam int unsigned N_MAX = 2 * (K_MAX + TAIL_STEPS);
  localparam int unsigned NU_MAX = 4;
  localparam int unsigned M_MAX = 1 << NU_MAX;
  localparam int unsigned EDGES_MAX = 2 * M_MAX;
  localparam int unsigned PUNCT_P_MAX = 8;
  localparam int unsigned MARKER_LEN = 64;
  localparam int unsigned ITER_MAX = 16;
  localparam int unsigned NUM_SLOTS = 4;

  // Field widths
  localparam int unsigned K_W = $clog2(K_MAX + 1);
  localparam int unsigned N_W = $clog2(N_MAX + 1);
  localparam int unsigned STEP_W = $clog2(K_MAX + TAIL_STEPS + 1);
  localparam int unsigned SYM_W = 6;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned REL_W = 6;
  localparam int unsigned PM_W = 8;
  localparam int unsigned TB_DEPTH = 32;
  localparam int unsigned SCALE_W = 5;
  localparam int unsigned STATE_W = NU_MAX;
  localparam int unsigned NU_W = $clog2(NU_MAX + 1);
  localparam int unsigned ITER_W = $clog2(ITER_MAX + 1);
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned GEN_W = 8;
  localparam int unsigned CRC_MAX_W = 32;
  localparam int unsigned WEIGHT_W = 4;

  // Value limits
  localparam int LLR_MAX = 31;
  localparam int REL_MAX = 63;
  localparam int PM_MAX = 255;
  localparam int unsigned SCALE_ONE = 16;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [REL_W-1:0] rel_t;
  typedef logic [PM_W-1:0] pm_t;
  typedef logic [STATE_W-1:0] state_t;

  // AXI and APB
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BURST = 16;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // Job opcodes
  typedef enum logic [7:0] {
    OP_DECODE = 8'h01,
    OP_ENCODE = 8'h02
  } opcode_e;

  // Completion status
  typedef enum logic [7:0] {
    ST_OK = 8'd0,
    ST_CRC_FAIL = 8'd1,
    ST_SYNC_LOST = 8'd2,
    ST_PARITY = 8'd3,
    ST_BUS_ERR = 8'd4,
    ST_ABORTED = 8'd5,
    ST_DESC_ERR = 8'd6
  } status_e;

  // Stop mask bits
  localparam int unsigned STOP_CRC = 0;
  localparam int unsigned STOP_STABLE = 1;

  // CRC length codes
  typedef enum logic [1:0] {
    CRC_NONE = 2'd0,
    CRC_16 = 2'd1,
    CRC_24 = 2'd2,
    CRC_32 = 2'd3
  } crc_len_e;

  // Register exchange update rule
  typedef enum logic {
    RULE_HAGENAUER = 1'b0,
    RULE_BATTAIL = 1'b1
  } rel_rule_e;

  // Descriptor, 32 bytes in four little-endian 64-bit words
  typedef struct packed {
    logic [63:0] reserved3;
    logic [63:0] in_addr;
    logic [63:0] out_addr;
    logic [31:0] tag;
    logic [5:0]  reserved0b;
    logic [1:0]  stop_mask;
    logic [2:0]  reserved0a;
    logic [4:0]  max_iter;
    logic [5:0]  reserved0;
    logic [1:0]  slot;
    logic [7:0]  opcode;
  } descriptor_t;

  // Completion, 16 bytes in two little-endian 64-bit words
  typedef struct packed {
    logic [12:0] reserved1;
    logic        flywheel;
    logic        inverted;
    logic        sync_valid;
    logic signed [15:0] sync_offset;
    logic [31:0] corrected_bits;
    logic [15:0] sq_index;
    logic [2:0]  reserved0;
    logic [4:0]  iters_used;
    logic [7:0]  status;
    logic [31:0] tag;
  } completion_t;

  // Edge table row as written by firmware
  typedef struct packed {
    logic [STATE_W-1:0] q_start;
    logic [STATE_W-1:0] q_end;
    logic m;
    logic [1:0] c;
  } edge_t;

  // Trellis in shift-register numbering, indexed by end state q and predecessor j
  typedef struct packed {
    logic valid;
    logic [NU_W-1:0] nu;
    logic [M_MAX-1:0] tie_pred1;
    logic [M_MAX-1:0][1:0] lab_m;
    logic [M_MAX-1:0][1:0][1:0] lab_c;
  } trellis_t;

  // Slot configuration as written by firmware
  typedef struct packed {
    logic [K_W-1:0] k;
    logic [3:0] punct_period;
    logic [2*PUNCT_P_MAX-1:0] punct_mask;
    logic [N_W-1:0] qpp_f1;
    logic [N_W-1:0] qpp_f2;
    crc_len_e crc_len;
    logic [CRC_MAX_W-1:0] crc_poly;
    logic [SCALE_W-1:0] scale;
    rel_rule_e rule;
  } slot_cfg_t;

  // Frame record from the synchronizer
  typedef struct packed {
    logic loss;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] generation;
    logic inverted;
    logic signed [15:0] slip;
    logic flywheel;
  } frame_rec_t;

  // SISO engine step tag, carried from input to output unchanged
  localparam int unsigned SISO_TAG_W = 24;

  typedef enum logic {
    MODE_INNER = 1'b0,
    MODE_OUTER = 1'b1
  } siso_mode_e;

  // ---- Slot derived values (decode datapath section) ----

  localparam int unsigned S_MAX = S_LARGE;
  localparam int unsigned BANK_W = $clog2(S_MAX);
  localparam int unsigned W_W = N_W;
  localparam int unsigned CRC_COLS = 64;

  // Values derived at slot commit, per the Algorithm document, section Slot derivations
  typedef struct packed {
    logic valid;
    logic s_divides_n;
    logic [GEN_W-1:0] generation;
    logic [N_W-1:0] n;
    logic [W_W-1:0] w;
    logic [N_W-1:0] enc_delta0;
    logic [N_W-1:0] enc_dd;
    logic [W_W-1:0] qpp_off_pi;
    logic [W_W-1:0] qpp_off_delta;
    logic [W_W-1:0] qpp_off_dd;
    logic [S_MAX-1:0][BANK_W-1:0] qpp_bank_pi;
    logic [S_MAX-1:0][BANK_W-1:0] qpp_bank_delta;
    logic [BANK_W-1:0] qpp_bank_dd;
    logic [S_MAX-1:0][STEP_W-1:0] rd_step;
    logic [S_MAX-1:0][3:0] rd_phase;
    logic [S_MAX-1:0][STEP_W-1:0] own_step;
    logic [CRC_COLS-1:0][CRC_MAX_W-1:0] crc_cols;
  } slot_derived_t;

  // ---- Job engine and error log (job engine section) ----

  // Memories named in parity error reports
  typedef enum logic [3:0] {
    MEM_NONE = 4'd0,
    MEM_FRAME = 4'd1,
    MEM_EXT_O2I = 4'd2,
    MEM_EXT_I2O = 4'd3,
    MEM_DECISION = 4'd4,
    MEM_ENC_ILV = 4'd5
  } mem_id_e;

  // Error log sources
  typedef enum logic [3:0] {
    ERR_SRC_NONE = 4'd0,
    ERR_SRC_CPL_WRITE = 4'd1,
    ERR_SRC_PARITY = 4'd2,
    ERR_SRC_BUS = 4'd3
  } err_source_e;

  // Bus error transfer kinds, the error code of an ERR_SRC_BUS entry
  typedef enum logic [7:0] {
    BUS_DESC_READ = 8'd0,
    BUS_DATA_READ = 8'd1,
    BUS_DATA_WRITE = 8'd2
  } bus_kind_e;

  // ---- Receive path configuration (receive path section) ----

  // ---- Register map (register file section) ----

endpackage
