// roller-sccc shared definitions

package rsc_pkg;

  // Build sizes
  localparam int unsigned S_LARGE = 8;
  localparam int unsigned S_SMALL = 2;
  localparam int unsigned STEPS_MAX = 2;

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

  // Upper predecessor of state q in a trellis of the given memory
  function automatic int unsigned pred1(int unsigned q, int unsigned memory);
    return ((q >> 1) | (1 << (memory - 1))) & (M_MAX - 1);
  endfunction

  // A state outside a smaller trellis is never read, so it keeps the full trellis predecessor,
  // and a state at or above M_MAX / 2 needs no select over nu
  function automatic logic pred1_moves(int unsigned q, int unsigned memory);
    return q < (1 << memory) && pred1(q, memory) != pred1(q, NU_MAX);
  endfunction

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
    AXI_RESP_OKAY   = 2'b00,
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
    CRC_16   = 2'd1,
    CRC_24   = 2'd2,
    CRC_32   = 2'd3
  } crc_len_e;

  // Register exchange update rule
  typedef enum logic {
    RULE_HAGENAUER = 1'b0,
    RULE_BATTAIL   = 1'b1
  } rel_rule_e;

  // Decoding algorithm of a slot, bit 0 is the SOVA rule
  typedef enum logic [1:0] {
    ALG_SOVA_HAGENAUER = 2'd0,
    ALG_SOVA_BATTAIL   = 2'd1,
    ALG_MAX_LOG_MAP    = 2'd2
  } algorithm_e;

  // Max-log-MAP engine sizes
  localparam int unsigned MAP_WINDOW = 32;
  localparam int unsigned MAP_BANKS = 4;
  localparam int unsigned MAP_SUM_W = 10;
  localparam int unsigned MAP_LLR_W = MAP_SUM_W + 1;
  localparam int unsigned MAP_OFFSET_W = $clog2(MAP_WINDOW);
  localparam int unsigned MAP_BANK_W = $clog2(MAP_BANKS);
  localparam int unsigned MAP_REACH_W = $clog2(NU_MAX + 1);
  localparam int unsigned MAP_COUNT_W = N_W + 1;
  localparam int MAP_SUM_MAX = (1 << MAP_SUM_W) - 1;

  // Start metrics of a max-log-MAP recursion
  typedef enum logic [1:0] {
    MAP_START_EQUAL    = 2'd0,
    MAP_START_STATE0   = 2'd1,
    MAP_START_HANDOVER = 2'd2
  } map_start_e;

  // Cost of a label bit against an LLR
  function automatic logic [LLR_W-1:0] bit_cost(logic label_bit, llr_t llr);
    if (llr[LLR_W-1] == label_bit) begin
      return '0;
    end
    return label_bit ? LLR_W'(llr) : LLR_W'(-llr);
  endfunction

  // Branch cost of a label pair, the upper bit against a and the lower bit against b
  localparam int unsigned MAP_LABELS = 4;

  function automatic logic [LLR_W-1:0] label_cost(logic [1:0] label, llr_t llr_a, llr_t llr_b);
    return bit_cost(label[1], llr_a) + bit_cost(label[0], llr_b);
  endfunction

  // Extrinsic of a soft value against its prior, scaled in sixteenths, rounded and clipped
  localparam int unsigned EXTRINSIC_DIFF_W = MAP_LLR_W + 1;
  localparam int unsigned EXTRINSIC_PRODUCT_W = EXTRINSIC_DIFF_W + SCALE_W + 1;

  typedef logic signed [MAP_LLR_W-1:0] soft_llr_t;
  typedef logic signed [EXTRINSIC_DIFF_W-1:0] extrinsic_diff_t;
  typedef logic signed [EXTRINSIC_PRODUCT_W-1:0] extrinsic_product_t;

  function automatic llr_t scaled_extrinsic(soft_llr_t soft_value, llr_t prior,
                                            logic [SCALE_W-1:0] scale);
    extrinsic_diff_t diff;
    extrinsic_product_t product;
    extrinsic_product_t rounded;

    diff = extrinsic_diff_t'(soft_value) - extrinsic_diff_t'(prior);
    product = extrinsic_product_t'(diff) * extrinsic_product_t'({1'b0, scale});
    rounded = (product + extrinsic_product_t'(SCALE_ONE / 2)) >>> $clog2(SCALE_ONE);
    if (rounded > extrinsic_product_t'(LLR_MAX)) begin
      return llr_t'(LLR_MAX);
    end else if (rounded < -extrinsic_product_t'(LLR_MAX)) begin
      return llr_t'(-LLR_MAX);
    end
    return llr_t'(rounded);
  endfunction

  // Successor i of state p in a trellis of the given memory
  function automatic int unsigned succ(int unsigned p, int unsigned i, int unsigned memory);
    return ((p << 1) | i) & ((1 << memory) - 1);
  endfunction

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
    logic [12:0]        reserved1;
    logic               flywheel;
    logic               inverted;
    logic               sync_valid;
    logic signed [15:0] sync_offset;
    logic [31:0]        corrected_bits;
    logic [15:0]        sq_index;
    logic [2:0]         reserved0;
    logic [4:0]         iters_used;
    logic [7:0]         status;
    logic [31:0]        tag;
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
    algorithm_e algorithm;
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

  // Window bank entry of one step
  typedef struct packed {
    logic [SISO_TAG_W-1:0] tag;
    llr_t llr_a;
    llr_t llr_b;
    logic first;
    logic known_start;
    logic last;
    logic stream_end;
  } map_step_t;

  // Output buffer entry of one decided step
  typedef struct packed {
    logic [SISO_TAG_W-1:0] tag;
    logic hard_m;
    logic [1:0] hard_c;
    llr_t ext_a;
    llr_t ext_b;
  } map_result_t;

  // Alpha buffer entry of one step
  typedef struct packed {
    logic [MAP_REACH_W-1:0] reach;
    pm_t [M_MAX-1:0] metric;
  } map_alpha_t;

  // Decode datapath sizes
  localparam int unsigned S_MAX = S_LARGE;
  localparam int unsigned BANK_W = $clog2(S_MAX);
  localparam int unsigned W_W = N_W;
  localparam int unsigned CRC_COLS = 64;

  // Values derived at slot commit (Decoding algorithm document, section Slot derivations)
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
  } slot_derived_t;

  // CRC column matrix of a job, derived from its latched length and polynomial
  typedef logic [CRC_COLS-1:0][CRC_MAX_W-1:0] crc_cols_t;

  // Extrinsic banks hold two values per word
  localparam int unsigned EXT_OFF_W = $clog2(N_MAX / S_SMALL);
  localparam int unsigned EXT_PAIR_W = 2 * LLR_W;
  localparam int unsigned DEC_WORD_W = 64;
  localparam int unsigned HALF_ID_W = 2;

  // Engine tag of an inner step. The half ID sits at the top of both tag forms.
  typedef struct packed {
    logic [HALF_ID_W-1:0] half_id;
    logic [SISO_TAG_W-HALF_ID_W-EXT_OFF_W-BANK_W-4:0] spare;
    logic owned;
    logic final_step;
    logic chan_hard;
    logic [BANK_W-1:0] bank;
    logic [EXT_OFF_W-1:0] offset;
  } inner_tag_t;

  // Engine tag of an outer step
  typedef struct packed {
    logic [HALF_ID_W-1:0] half_id;
    logic [SISO_TAG_W-HALF_ID_W-5:0] spare;
    logic own_a;
    logic own_b;
    logic info;
    logic final_step;
  } outer_tag_t;

  // Error log sources
  typedef enum logic [3:0] {
    ERR_SRC_NONE = 4'd0,
    ERR_SRC_CPL_WRITE = 4'd1,
    ERR_SRC_BUS = 4'd2,
    ERR_SRC_PARITY = 4'd3,
    ERR_SRC_DESC = 4'd4
  } err_source_e;

  // Memories in a PARITY entry code
  typedef enum logic [3:0] {
    MEM_FRAME = 4'd0,
    MEM_EXT_O2I = 4'd1,
    MEM_EXT_I2O = 4'd2,
    MEM_DECISION = 4'd3,
    MEM_ENC_ILV = 4'd4
  } mem_id_e;

  // Transfer kinds in a BUS entry code, bits [5:4]
  typedef enum logic [1:0] {
    XFER_DESC_READ  = 2'd0,
    XFER_DATA_READ  = 2'd1,
    XFER_DATA_WRITE = 2'd2
  } xfer_kind_e;

  // Failed checks in a DESC entry code
  typedef enum logic [7:0] {
    DESC_OK = 8'd0,
    DESC_OPCODE = 8'd1,
    DESC_SLOT = 8'd2,
    DESC_S_DIVIDES_N = 8'd3,
    DESC_MAX_ITER = 8'd4,
    DESC_OUTER_TRELLIS = 8'd5,
    DESC_INNER_TRELLIS = 8'd6,
    DESC_ALIGNMENT = 8'd7,
    DESC_FRAME = 8'd8
  } desc_check_e;

  // PARITY entry address: [15:0] word, [19:16] bank, [20] buffer
  localparam int unsigned PAR_WORD_W = 16;
  localparam int unsigned PAR_BANK_W = 4;

  // Receive channels
  localparam int unsigned NUM_CHANNELS = 2;
  localparam int unsigned CH_A = 0;
  localparam int unsigned CH_B = 1;

  // Correlator, thresholds and windows
  localparam int unsigned SYNC_THRESH_W = 12;
  localparam int unsigned SYNC_CORR_W = SYNC_THRESH_W + 1;
  localparam int unsigned SYNC_CORR_STAGES = 3;
  localparam int unsigned SYNC_WINDOW = 8;
  localparam int unsigned SYNC_MISS_W = 4;
  localparam int unsigned SYNC_OFFSET_W = N_W + 2;

  // Per-channel deskew delay and the combined delay line, in symbols
  localparam int unsigned DESKEW_NOMINAL = 94;
  localparam int unsigned DESKEW_RANGE = 8;
  localparam int unsigned DESKEW_MIN = DESKEW_NOMINAL - DESKEW_RANGE;
  localparam int unsigned DESKEW_MAX = DESKEW_NOMINAL + DESKEW_RANGE;
  localparam int unsigned DESKEW_W = $clog2(DESKEW_MAX + 1);
  localparam int unsigned SYNC_DELAY = 96;
  localparam int unsigned SYNC_COMBINE_STAGES = 1;

  // Polarity-corrected channel symbol, one bit wider so that -32 negates
  localparam int unsigned CH_SYM_W = SYM_W + 1;

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [CH_SYM_W-1:0] ch_sym_t;

  // Record queue of the LLR store
  localparam int unsigned REC_FIFO_DEPTH = 4;

  // Steps from a marker decision to the writer reaching that marker's first symbol, at offset 0
  localparam int unsigned SYNC_EVENT_LEAD = SYNC_DELAY - MARKER_LEN - SYNC_WINDOW - SYNC_CORR_STAGES;
  localparam int unsigned SYNC_LEAD_W = $clog2(SYNC_EVENT_LEAD + SYNC_WINDOW + 1);

  typedef logic signed [SYNC_OFFSET_W-1:0] sync_offset_t;

  // Frame boundary decided by the synchronizer, applied by the writer at the marker's first symbol
  typedef struct packed {
    logic capture;
    logic loss;
    logic signed [15:0] slip;
    logic inverted;
    logic flywheel;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] generation;
    logic [N_W-1:0] n;
    logic [W_W-1:0] w;
    logic [SYNC_LEAD_W-1:0] lead;
  } sync_event_t;

  // Register map
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  // Identification
  localparam logic [15:0] ID_IDENT = 16'h5CCC;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd2;
  localparam logic [7:0] ID_VERSION = {ID_MAJOR, ID_MINOR};
  localparam int unsigned ID_STEPS_W = 4;
  localparam int unsigned ID_ENGINES_W = 4;

  // Control and status
  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_CTRL = 12'h004;
  localparam reg_addr_t REG_STATUS = 12'h008;
  localparam reg_addr_t REG_IRQ_STATUS = 12'h00C;
  localparam reg_addr_t REG_IRQ_ENABLE = 12'h010;
  localparam reg_addr_t REG_ABORT = 12'h014;
  localparam reg_addr_t REG_HALT_CLEAR = 12'h018;

  // Rings
  localparam reg_addr_t REG_SQ_BASE_LO = 12'h020;
  localparam reg_addr_t REG_SQ_BASE_HI = 12'h024;
  localparam reg_addr_t REG_SQ_SIZE = 12'h028;
  localparam reg_addr_t REG_SQ_TAIL = 12'h02C;
  localparam reg_addr_t REG_SQ_HEAD = 12'h030;
  localparam reg_addr_t REG_CQ_BASE_LO = 12'h040;
  localparam reg_addr_t REG_CQ_BASE_HI = 12'h044;
  localparam reg_addr_t REG_CQ_SIZE = 12'h048;
  localparam reg_addr_t REG_CQ_HEAD = 12'h04C;
  localparam reg_addr_t REG_CQ_TAIL = 12'h050;

  // Receive path
  localparam reg_addr_t REG_RX_CHAN = 12'h080;
  localparam reg_addr_t REG_RX_SLOT = 12'h084;
  localparam reg_addr_t REG_MARKER_LO = 12'h088;
  localparam reg_addr_t REG_MARKER_HI = 12'h08C;
  localparam reg_addr_t REG_SYNC_THRESH = 12'h090;
  localparam reg_addr_t REG_FLYWHEEL = 12'h094;
  localparam reg_addr_t REG_CHAN_THRESH = 12'h098;

  // Configuration slots, base plus slot times stride plus offset
  localparam reg_addr_t REG_SLOT_BASE = 12'h100;
  localparam reg_addr_t REG_SLOT_STRIDE = 12'h040;
  localparam reg_addr_t SLOT_OFS_K = 12'h000;
  localparam reg_addr_t SLOT_OFS_PUNCT = 12'h004;
  localparam reg_addr_t SLOT_OFS_QPP_F1 = 12'h008;
  localparam reg_addr_t SLOT_OFS_QPP_F2 = 12'h00C;
  localparam reg_addr_t SLOT_OFS_CRC = 12'h010;
  localparam reg_addr_t SLOT_OFS_POLY = 12'h014;
  localparam reg_addr_t SLOT_OFS_OPTIONS = 12'h018;
  localparam reg_addr_t SLOT_OFS_COMMIT = 12'h01C;
  localparam reg_addr_t SLOT_OFS_STATUS = 12'h020;

  // Edge tables
  localparam reg_addr_t REG_TRELLIS_OUTER = 12'h200;
  localparam reg_addr_t REG_TRELLIS_INNER = 12'h280;
  localparam reg_addr_t REG_TABLE_CFG = 12'h300;
  localparam reg_addr_t REG_TABLE_COMMIT = 12'h304;
  localparam reg_addr_t REG_TABLE_STATUS = 12'h308;

  // Statistics, completion counters indexed by status code
  localparam reg_addr_t REG_STAT_CPL = 12'h400;
  localparam reg_addr_t REG_STAT_FRAMES = 12'h420;
  localparam reg_addr_t REG_STAT_FLYWHEEL = 12'h424;
  localparam reg_addr_t REG_STAT_SLIPS = 12'h428;
  localparam reg_addr_t REG_STAT_LOSSES = 12'h42C;
  localparam reg_addr_t REG_STAT_INVERSIONS = 12'h430;
  localparam reg_addr_t REG_STAT_OVERFLOWS = 12'h434;
  localparam reg_addr_t REG_STAT_ITERATIONS = 12'h438;
  localparam reg_addr_t REG_STAT_DESKEWS = 12'h43C;
  localparam int unsigned NUM_STATUS = 7;
  localparam int unsigned STAT_W = 32;

  // Error log
  localparam reg_addr_t REG_ERR_INFO = 12'h480;
  localparam reg_addr_t REG_ERR_TAG = 12'h484;
  localparam reg_addr_t REG_ERR_ADDR_LO = 12'h488;
  localparam reg_addr_t REG_ERR_ADDR_HI = 12'h48C;
  localparam reg_addr_t REG_ERR_COUNT = 12'h490;
  localparam reg_addr_t REG_ERR_POP = 12'h494;
  localparam int unsigned ERR_LOG_DEPTH = 4;
  localparam int unsigned ERR_DROP_W = 16;

  // CTRL and STATUS fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_RX_ENABLE = 1;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_HALTED = 1;
  localparam int unsigned STATUS_SLOT_BUSY = 2;
  localparam int unsigned STATUS_OUTER_PENDING = 6;
  localparam int unsigned STATUS_INNER_PENDING = 7;
  localparam int unsigned STATUS_SYNC_STATE = 8;
  localparam int unsigned SYNC_STATE_W = 3;

  // Interrupt sources
  typedef enum logic [2:0] {
    IRQ_CPL = 3'd0,
    IRQ_ERR = 3'd1,
    IRQ_HALT = 3'd2,
    IRQ_SYNC_LOSS = 3'd3,
    IRQ_PARITY = 3'd4
  } irq_source_e;
  localparam int unsigned NUM_IRQ = 5;

  // Synchronizer states as reported in STATUS
  typedef enum logic [2:0] {
    SYNC_SEARCH = 3'd0,
    SYNC_VERIFY = 3'd1,
    SYNC_LOCK = 3'd2,
    SYNC_FLYWHEEL = 3'd3
  } sync_state_e;

  // ABORT, HALT_CLEAR and ring fields
  localparam int unsigned ABORT_VALID = 31;
  localparam int unsigned RING_INDEX_W = 16;
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned SQ_BASE_ALIGN = 5;
  localparam int unsigned CQ_BASE_ALIGN = 4;

  // Receive path fields
  localparam int unsigned RX_CHAN_EN = 0;
  localparam int unsigned RX_CHAN_WEIGHT_A = 8;
  localparam int unsigned RX_CHAN_WEIGHT_B = 12;
  localparam int unsigned THRESH_TRACK = 16;
  localparam logic [WEIGHT_W-1:0] RX_WEIGHT_RESET = 4'd8;
  localparam logic [NUM_CHANNELS-1:0] RX_CHAN_EN_RESET = 2'b01;
  localparam logic [SYNC_THRESH_W-1:0] THRESH_ACQUIRE_RESET = 12'd320;
  localparam logic [SYNC_THRESH_W-1:0] THRESH_TRACK_RESET = 12'd192;
  localparam logic [SYNC_THRESH_W-1:0] THRESH_CHANNEL_RESET = 12'd256;
  localparam logic [SYNC_MISS_W-1:0] FLYWHEEL_RESET = 4'd3;

  // Slot fields
  localparam int unsigned PUNCT_MASK_LSB = 16;
  localparam int unsigned OPTIONS_ALGORITHM = 8;
  localparam int unsigned ALGORITHM_W = 2;
  localparam int unsigned SLOT_ST_COMMITTED = 0;
  localparam int unsigned SLOT_ST_VALID = 1;
  localparam int unsigned SLOT_ST_S_DIVIDES_N = 2;
  localparam int unsigned SLOT_ST_BUSY = 3;
  localparam int unsigned SLOT_ST_GENERATION = 8;
  localparam int unsigned SLOT_ST_N = 16;

  // Edge table fields
  localparam int unsigned EDGE_W = 2 * STATE_W + 3;
  localparam int unsigned TABLE_CFG_NU_INNER = 4;
  localparam int unsigned TABLE_ST_PENDING = 4;

  // Error log fields
  localparam int unsigned ERR_INFO_CODE = 8;
  localparam int unsigned ERR_INFO_SQ_INDEX = 16;
  localparam int unsigned ERR_COUNT_DROPPED = 16;
  localparam int unsigned ERR_POP_POP = 0;
  localparam int unsigned ERR_POP_CLEAR_DROPPED = 1;

endpackage
