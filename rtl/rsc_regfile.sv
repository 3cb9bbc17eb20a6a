// APB4 register file

module rsc_regfile
  import rsc_pkg::*;
#(
    parameter int unsigned S     = 8,
    parameter int unsigned STEPS = 1,
    parameter int unsigned SLOTS = NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    rsc_cfg_if.regfile     cfg,
    rsc_rx_cfg_if.regfile  rx,
    rsc_job_ctl_if.regfile job
);

  localparam int unsigned NUM_COUNTERS = NUM_STATUS + 8;
  localparam int unsigned ROW_W = $clog2(EDGES_MAX);
  localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned LEVEL_W = $clog2(ERR_LOG_DEPTH + 1);
  localparam int unsigned SLOT_INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam logic [APB_ADDR_W-1:0] SLOT_REGION = 12'h100;
  localparam logic [APB_ADDR_W-1:0] TABLE_REGION = 12'h200;
  localparam logic [APB_ADDR_W-1:0] STAT_RX_BASE = REG_STAT_FRAMES;

  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_ABORT,
    SEL_HALT_CLEAR,
    SEL_SQ_BASE_LO,
    SEL_SQ_BASE_HI,
    SEL_SQ_SIZE,
    SEL_SQ_TAIL,
    SEL_SQ_HEAD,
    SEL_CQ_BASE_LO,
    SEL_CQ_BASE_HI,
    SEL_CQ_SIZE,
    SEL_CQ_HEAD,
    SEL_CQ_TAIL,
    SEL_RX_CHAN,
    SEL_RX_SLOT,
    SEL_MARKER_LO,
    SEL_MARKER_HI,
    SEL_SYNC_THRESH,
    SEL_FLYWHEEL,
    SEL_CHAN_THRESH,
    SEL_SLOT_K,
    SEL_SLOT_PUNCT,
    SEL_SLOT_QPP_F1,
    SEL_SLOT_QPP_F2,
    SEL_SLOT_CRC,
    SEL_SLOT_POLY,
    SEL_SLOT_OPTIONS,
    SEL_SLOT_COMMIT,
    SEL_SLOT_STATUS,
    SEL_EDGE_OUTER,
    SEL_EDGE_INNER,
    SEL_TABLE_CFG,
    SEL_TABLE_COMMIT,
    SEL_TABLE_STATUS,
    SEL_STAT,
    SEL_ERR_INFO,
    SEL_ERR_TAG,
    SEL_ERR_ADDR_LO,
    SEL_ERR_ADDR_HI,
    SEL_ERR_COUNT,
    SEL_ERR_POP
  } sel_e;

  // Control registers
  logic ctrl_enable;
  logic ctrl_rx_enable;
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [31:SQ_BASE_ALIGN] sq_base_lo;
  logic [31:0] sq_base_hi;
  logic [RING_LOG2_W-1:0] sq_log2;
  logic [RING_INDEX_W-1:0] sq_tail;
  logic [31:CQ_BASE_ALIGN] cq_base_lo;
  logic [31:0] cq_base_hi;
  logic [RING_LOG2_W-1:0] cq_log2;
  logic [RING_INDEX_W-1:0] cq_head;

  // Receive path registers
  logic [NUM_CHANNELS-1:0] rx_chan_enable;
  logic [NUM_CHANNELS-1:0][WEIGHT_W-1:0] rx_weight;
  logic [SLOT_W-1:0] rx_slot;
  logic [MARKER_LEN-1:0] marker;
  logic [SYNC_THRESH_W-1:0] thresh_acquire;
  logic [SYNC_THRESH_W-1:0] thresh_track;
  logic [SYNC_THRESH_W-1:0] thresh_channel;
  logic [SYNC_MISS_W-1:0] flywheel;

  // Slots
  slot_cfg_t [SLOTS-1:0] slot_shadow;
  slot_cfg_t [SLOTS-1:0] slot_active;
  slot_derived_t [SLOTS-1:0] slot_derived;
  logic [SLOTS-1:0] slot_committed;
  logic [SLOTS-1:0] slot_request;
  logic [SLOTS-1:0] slot_busy;
  logic commit_running;
  logic [SLOT_INDEX_W-1:0] commit_slot;
  logic commit_start;
  logic commit_done;
  slot_derived_t commit_result;

  // Edge tables
  edge_t [EDGES_MAX-1:0] outer_rows;
  edge_t [EDGES_MAX-1:0] inner_rows;
  logic [NU_W-1:0] nu_outer;
  logic [NU_W-1:0] nu_inner;
  logic outer_start;
  logic inner_start;
  logic outer_pending;
  logic inner_pending;
  logic outer_load;
  logic inner_load;
  trellis_t trellis_outer;
  trellis_t trellis_inner;
  logic job_active;

  // Statistics and error log
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic [NUM_COUNTERS-1:0][STAT_W-1:0] counters;
  logic log_pop;
  logic log_clear_dropped;
  logic [3:0] head_source;
  logic [7:0] head_code;
  logic [RING_INDEX_W-1:0] head_sq_index;
  logic [31:0] head_tag;
  logic [AXI_ADDR_W-1:0] head_addr;
  logic [LEVEL_W-1:0] log_level;
  logic [ERR_DROP_W-1:0] log_dropped;

  // Address decode
  sel_e sel;
  logic mapped;
  logic writable;
  logic blocked;
  logic value_bad;
  logic [SLOT_INDEX_W-1:0] sel_slot;
  logic [ROW_W-1:0] sel_row;
  logic [COUNTER_INDEX_W-1:0] sel_counter;
  logic [APB_ADDR_W-1:0] slot_offset;

  // Decode the address of the setup phase
  always_comb begin
    sel = SEL_NONE;
    sel_slot = SLOT_INDEX_W'(apb_paddr[7:6]);
    sel_row = apb_paddr[6:2];
    sel_counter = '0;
    slot_offset = {6'd0, apb_paddr[5:0]};

    case (apb_paddr)
      REG_ID: sel = SEL_ID;
      REG_CTRL: sel = SEL_CTRL;
      REG_STATUS: sel = SEL_STATUS;
      REG_IRQ_STATUS: sel = SEL_IRQ_STATUS;
      REG_IRQ_ENABLE: sel = SEL_IRQ_ENABLE;
      REG_ABORT: sel = SEL_ABORT;
      REG_HALT_CLEAR: sel = SEL_HALT_CLEAR;
      REG_SQ_BASE_LO: sel = SEL_SQ_BASE_LO;
      REG_SQ_BASE_HI: sel = SEL_SQ_BASE_HI;
      REG_SQ_SIZE: sel = SEL_SQ_SIZE;
      REG_SQ_TAIL: sel = SEL_SQ_TAIL;
      REG_SQ_HEAD: sel = SEL_SQ_HEAD;
      REG_CQ_BASE_LO: sel = SEL_CQ_BASE_LO;
      REG_CQ_BASE_HI: sel = SEL_CQ_BASE_HI;
      REG_CQ_SIZE: sel = SEL_CQ_SIZE;
      REG_CQ_HEAD: sel = SEL_CQ_HEAD;
      REG_CQ_TAIL: sel = SEL_CQ_TAIL;
      REG_RX_CHAN: sel = SEL_RX_CHAN;
      REG_RX_SLOT: sel = SEL_RX_SLOT;
      REG_MARKER_LO: sel = SEL_MARKER_LO;
      REG_MARKER_HI: sel = SEL_MARKER_HI;
      REG_SYNC_THRESH: sel = SEL_SYNC_THRESH;
      REG_FLYWHEEL: sel = SEL_FLYWHEEL;
      REG_CHAN_THRESH: sel = SEL_CHAN_THRESH;
      REG_TABLE_CFG: sel = SEL_TABLE_CFG;
      REG_TABLE_COMMIT: sel = SEL_TABLE_COMMIT;
      REG_TABLE_STATUS: sel = SEL_TABLE_STATUS;
      REG_ERR_INFO: sel = SEL_ERR_INFO;
      REG_ERR_TAG: sel = SEL_ERR_TAG;
      REG_ERR_ADDR_LO: sel = SEL_ERR_ADDR_LO;
      REG_ERR_ADDR_HI: sel = SEL_ERR_ADDR_HI;
      REG_ERR_COUNT: sel = SEL_ERR_COUNT;
      REG_ERR_POP: sel = SEL_ERR_POP;
      default: sel = SEL_NONE;
    endcase

    // Leave out the registers of slots past SLOTS, which only a reduced layout has
    if ((apb_paddr & ~12'h0FF) == SLOT_REGION && 32'(apb_paddr[7:6]) < SLOTS) begin
      case (slot_offset)
        SLOT_OFS_K: sel = SEL_SLOT_K;
        SLOT_OFS_PUNCT: sel = SEL_SLOT_PUNCT;
        SLOT_OFS_QPP_F1: sel = SEL_SLOT_QPP_F1;
        SLOT_OFS_QPP_F2: sel = SEL_SLOT_QPP_F2;
        SLOT_OFS_CRC: sel = SEL_SLOT_CRC;
        SLOT_OFS_POLY: sel = SEL_SLOT_POLY;
        SLOT_OFS_OPTIONS: sel = SEL_SLOT_OPTIONS;
        SLOT_OFS_COMMIT: sel = SEL_SLOT_COMMIT;
        SLOT_OFS_STATUS: sel = SEL_SLOT_STATUS;
        default: sel = SEL_NONE;
      endcase
    end

    if ((apb_paddr & ~12'h0FF) == TABLE_REGION && apb_paddr[1:0] == 2'b00) begin
      sel = apb_paddr[7] ? SEL_EDGE_INNER : SEL_EDGE_OUTER;
    end

    if (apb_paddr[1:0] == 2'b00) begin
      if (apb_paddr >= REG_STAT_CPL && apb_paddr < REG_STAT_CPL + 12'(4 * NUM_STATUS)) begin
        sel = SEL_STAT;
        sel_counter = COUNTER_INDEX_W'((apb_paddr - REG_STAT_CPL) >> 2);
      end
      if (apb_paddr >= STAT_RX_BASE && apb_paddr <= REG_STAT_DESKEWS) begin
        sel = SEL_STAT;
        sel_counter = COUNTER_INDEX_W'(NUM_STATUS) + COUNTER_INDEX_W'((apb_paddr - STAT_RX_BASE) >> 2);
      end
    end
  end

  // Apply the access rules
  always_comb begin
    mapped = (sel != SEL_NONE);
    writable = !(sel inside {SEL_ID, SEL_STATUS, SEL_SQ_HEAD, SEL_CQ_TAIL, SEL_SLOT_STATUS,
                             SEL_TABLE_STATUS, SEL_ERR_INFO, SEL_ERR_TAG, SEL_ERR_ADDR_LO,
                             SEL_ERR_ADDR_HI, SEL_ERR_COUNT});

    blocked = 1'b0;
    case (sel)
      SEL_SLOT_K, SEL_SLOT_PUNCT, SEL_SLOT_QPP_F1, SEL_SLOT_QPP_F2, SEL_SLOT_CRC, SEL_SLOT_POLY,
      SEL_SLOT_OPTIONS, SEL_SLOT_COMMIT:
      blocked = slot_busy[sel_slot];
      SEL_EDGE_OUTER: blocked = outer_pending;
      SEL_EDGE_INNER: blocked = inner_pending;
      SEL_TABLE_CFG: blocked = outer_pending || inner_pending;
      SEL_TABLE_COMMIT:
      blocked = (apb_pwdata[0] && outer_pending) || (apb_pwdata[1] && inner_pending);
      SEL_SQ_BASE_LO, SEL_SQ_BASE_HI, SEL_SQ_SIZE, SEL_CQ_BASE_LO, SEL_CQ_BASE_HI, SEL_CQ_SIZE:
      blocked = ctrl_enable || job_active;
      SEL_RX_SLOT, SEL_MARKER_LO, SEL_MARKER_HI, SEL_SYNC_THRESH, SEL_FLYWHEEL, SEL_CHAN_THRESH:
      blocked = ctrl_rx_enable;
      default: blocked = 1'b0;
    endcase

    case (sel)
      SEL_SQ_TAIL: value_bad = ((apb_pwdata >> sq_log2) != '0);
      SEL_CQ_HEAD: value_bad = ((apb_pwdata >> cq_log2) != '0);
      SEL_RX_SLOT: value_bad = (32'(apb_pwdata[SLOT_W-1:0]) >= SLOTS);
      default: value_bad = 1'b0;
    endcase
  end

  // Read data
  logic [APB_DATA_W-1:0] read_value;
  slot_cfg_t shadow_sel;
  edge_t row_sel;

  // Select the read data
  always_comb begin
    shadow_sel = slot_shadow[sel_slot];
    row_sel = (sel == SEL_EDGE_INNER) ? inner_rows[sel_row] : outer_rows[sel_row];
    read_value = '0;
    case (sel)
      SEL_ID: read_value = {ID_IDENT, ID_VERSION, ID_STEPS_W'(STEPS), ID_ENGINES_W'(S)};
      SEL_CTRL: begin
        read_value[CTRL_ENABLE] = ctrl_enable;
        read_value[CTRL_RX_ENABLE] = ctrl_rx_enable;
      end
      SEL_STATUS: begin
        read_value[STATUS_BUSY] = job_active;
        read_value[STATUS_HALTED] = job.halted;
        read_value[STATUS_SLOT_BUSY+:SLOTS] = slot_busy;
        read_value[STATUS_OUTER_PENDING] = outer_pending;
        read_value[STATUS_INNER_PENDING] = inner_pending;
        read_value[STATUS_SYNC_STATE+:SYNC_STATE_W] = rx.sync_state;
      end
      SEL_IRQ_STATUS: read_value[NUM_IRQ-1:0] = irq_status;
      SEL_IRQ_ENABLE: read_value[NUM_IRQ-1:0] = irq_enable;
      SEL_SQ_BASE_LO: read_value[31:SQ_BASE_ALIGN] = sq_base_lo;
      SEL_SQ_BASE_HI: read_value = sq_base_hi;
      SEL_SQ_SIZE: read_value[RING_LOG2_W-1:0] = sq_log2;
      SEL_SQ_TAIL: read_value[RING_INDEX_W-1:0] = sq_tail;
      SEL_SQ_HEAD: read_value[RING_INDEX_W-1:0] = job.sq_head;
      SEL_CQ_BASE_LO: read_value[31:CQ_BASE_ALIGN] = cq_base_lo;
      SEL_CQ_BASE_HI: read_value = cq_base_hi;
      SEL_CQ_SIZE: read_value[RING_LOG2_W-1:0] = cq_log2;
      SEL_CQ_HEAD: read_value[RING_INDEX_W-1:0] = cq_head;
      SEL_CQ_TAIL: read_value[RING_INDEX_W-1:0] = job.cq_tail;
      SEL_RX_CHAN: begin
        read_value[RX_CHAN_EN+:NUM_CHANNELS]   = rx_chan_enable;
        read_value[RX_CHAN_WEIGHT_A+:WEIGHT_W] = rx_weight[0];
        read_value[RX_CHAN_WEIGHT_B+:WEIGHT_W] = rx_weight[1];
      end
      SEL_RX_SLOT: read_value[SLOT_W-1:0] = rx_slot;
      SEL_MARKER_LO: read_value = marker[31:0];
      SEL_MARKER_HI: read_value = marker[63:32];
      SEL_SYNC_THRESH: begin
        read_value[SYNC_THRESH_W-1:0] = thresh_acquire;
        read_value[THRESH_TRACK+:SYNC_THRESH_W] = thresh_track;
      end
      SEL_FLYWHEEL: read_value[SYNC_MISS_W-1:0] = flywheel;
      SEL_CHAN_THRESH: read_value[SYNC_THRESH_W-1:0] = thresh_channel;
      SEL_SLOT_K: read_value[K_W-1:0] = shadow_sel.k;
      SEL_SLOT_PUNCT: begin
        read_value[3:0] = shadow_sel.punct_period;
        read_value[PUNCT_MASK_LSB+:2*PUNCT_P_MAX] = shadow_sel.punct_mask;
      end
      SEL_SLOT_QPP_F1: read_value[N_W-1:0] = shadow_sel.qpp_f1;
      SEL_SLOT_QPP_F2: read_value[N_W-1:0] = shadow_sel.qpp_f2;
      SEL_SLOT_CRC: read_value[1:0] = shadow_sel.crc_len;
      SEL_SLOT_POLY: read_value = shadow_sel.crc_poly;
      SEL_SLOT_OPTIONS: begin
        read_value[SCALE_W-1:0] = shadow_sel.scale;
        read_value[OPTIONS_ALGORITHM+:ALGORITHM_W] = shadow_sel.algorithm;
      end
      SEL_SLOT_STATUS: begin
        read_value[SLOT_ST_COMMITTED] = slot_committed[sel_slot];
        read_value[SLOT_ST_VALID] = slot_derived[sel_slot].valid;
        read_value[SLOT_ST_S_DIVIDES_N] = slot_derived[sel_slot].s_divides_n;
        read_value[SLOT_ST_BUSY] = slot_busy[sel_slot];
        read_value[SLOT_ST_GENERATION+:GEN_W] = slot_derived[sel_slot].generation;
        read_value[SLOT_ST_N+:N_W] = slot_derived[sel_slot].n;
      end
      SEL_EDGE_OUTER, SEL_EDGE_INNER: read_value[EDGE_W-1:0] = row_sel;
      SEL_TABLE_CFG: begin
        read_value[NU_W-1:0] = nu_outer;
        read_value[TABLE_CFG_NU_INNER+:NU_W] = nu_inner;
      end
      SEL_TABLE_STATUS: begin
        read_value[0] = trellis_outer.valid;
        read_value[1] = trellis_inner.valid;
        read_value[TABLE_ST_PENDING] = outer_pending;
        read_value[TABLE_ST_PENDING+1] = inner_pending;
      end
      SEL_STAT: read_value = counters[sel_counter];
      SEL_ERR_INFO: begin
        read_value[3:0] = head_source;
        read_value[ERR_INFO_CODE+:8] = head_code;
        read_value[ERR_INFO_SQ_INDEX+:RING_INDEX_W] = head_sq_index;
      end
      SEL_ERR_TAG: read_value = head_tag;
      SEL_ERR_ADDR_LO: read_value = head_addr[31:0];
      SEL_ERR_ADDR_HI: read_value = head_addr[63:32];
      SEL_ERR_COUNT: begin
        read_value[LEVEL_W-1:0] = log_level;
        read_value[ERR_COUNT_DROPPED+:ERR_DROP_W] = log_dropped;
      end
      default: read_value = '0;
    endcase
  end

  // APB phases
  logic setup;
  logic access;
  logic error_next;
  logic error_q;
  sel_e sel_q;
  logic [SLOT_INDEX_W-1:0] slot_q;
  logic [ROW_W-1:0] row_q;
  logic [COUNTER_INDEX_W-1:0] counter_q;
  logic [APB_DATA_W-1:0] read_q;

  assign setup = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;

  // Capture decode, response and read data in the setup phase
  assign error_next = !mapped || (apb_paddr[1:0] != 2'b00)
      || (apb_pwrite && (!writable || (apb_pstrb != 4'hF) || blocked || value_bad));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      sel_q <= SEL_NONE;
      slot_q <= '0;
      row_q <= '0;
      counter_q <= '0;
      read_q <= '0;
    end else if (setup) begin
      error_q <= error_next;
      sel_q <= sel;
      slot_q <= sel_slot;
      row_q <= sel_row;
      counter_q <= sel_counter;
      read_q <= (error_next || apb_pwrite) ? '0 : read_value;
    end
  end

  assign apb_prdata  = read_q;
  assign apb_pready  = rst_n;
  assign apb_pslverr = access && error_q;

  // Access phase writes
  logic write;
  logic [APB_DATA_W-1:0] wdata;

  assign write = access && apb_pwrite && !error_q;
  assign wdata = apb_pwdata;

  // Write to one register in the access phase
  function automatic logic hit(sel_e which);
    return write && (sel_q == which);
  endfunction

  // Start a waiting commit and decode the command writes
  assign commit_start = !commit_running && (slot_request != '0);
  assign outer_start = hit(SEL_TABLE_COMMIT) && wdata[0];
  assign inner_start = hit(SEL_TABLE_COMMIT) && wdata[1];
  assign log_pop = hit(SEL_ERR_POP) && wdata[ERR_POP_POP];
  assign log_clear_dropped = hit(SEL_ERR_POP) && wdata[ERR_POP_CLEAR_DROPPED];

  // Clear the counter written
  always_comb begin
    counter_clear = '0;
    if (hit(SEL_STAT)) counter_clear[counter_q] = 1'b1;
  end

  // Mark slots with a commit waiting or running
  always_comb begin
    for (int n = 0; n < SLOTS; n++) begin
      slot_busy[n] = slot_request[n] || (commit_running && (commit_slot == SLOT_INDEX_W'(n)));
    end
  end

  // Write the control, ring and receive path registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_rx_enable <= 1'b0;
      irq_enable <= '0;
      sq_base_lo <= '0;
      sq_base_hi <= '0;
      sq_log2 <= '0;
      sq_tail <= '0;
      cq_base_lo <= '0;
      cq_base_hi <= '0;
      cq_log2 <= '0;
      cq_head <= '0;
      rx_chan_enable <= RX_CHAN_EN_RESET;
      rx_weight <= {RX_WEIGHT_RESET, RX_WEIGHT_RESET};
      rx_slot <= '0;
      marker <= '0;
      thresh_acquire <= THRESH_ACQUIRE_RESET;
      thresh_track <= THRESH_TRACK_RESET;
      thresh_channel <= THRESH_CHANNEL_RESET;
      flywheel <= FLYWHEEL_RESET;
    end else begin
      if (hit(SEL_CTRL)) begin
        ctrl_enable <= wdata[CTRL_ENABLE];
        ctrl_rx_enable <= wdata[CTRL_RX_ENABLE];
      end
      if (hit(SEL_IRQ_ENABLE)) irq_enable <= wdata[NUM_IRQ-1:0];
      if (hit(SEL_SQ_BASE_LO)) sq_base_lo <= wdata[31:SQ_BASE_ALIGN];
      if (hit(SEL_SQ_BASE_HI)) sq_base_hi <= wdata;
      if (hit(SEL_SQ_SIZE)) sq_log2 <= wdata[RING_LOG2_W-1:0];
      if (hit(SEL_SQ_TAIL)) sq_tail <= wdata[RING_INDEX_W-1:0];
      if (hit(SEL_CQ_BASE_LO)) cq_base_lo <= wdata[31:CQ_BASE_ALIGN];
      if (hit(SEL_CQ_BASE_HI)) cq_base_hi <= wdata;
      if (hit(SEL_CQ_SIZE)) cq_log2 <= wdata[RING_LOG2_W-1:0];
      if (hit(SEL_CQ_HEAD)) cq_head <= wdata[RING_INDEX_W-1:0];
      if (hit(SEL_RX_CHAN)) begin
        rx_chan_enable <= wdata[RX_CHAN_EN+:NUM_CHANNELS];
        rx_weight[0]   <= wdata[RX_CHAN_WEIGHT_A+:WEIGHT_W];
        rx_weight[1]   <= wdata[RX_CHAN_WEIGHT_B+:WEIGHT_W];
      end
      if (hit(SEL_RX_SLOT)) rx_slot <= wdata[SLOT_W-1:0];
      if (hit(SEL_MARKER_LO)) marker[31:0] <= wdata;
      if (hit(SEL_MARKER_HI)) marker[63:32] <= wdata;
      if (hit(SEL_SYNC_THRESH)) begin
        thresh_acquire <= wdata[SYNC_THRESH_W-1:0];
        thresh_track   <= wdata[THRESH_TRACK+:SYNC_THRESH_W];
      end
      if (hit(SEL_FLYWHEEL)) flywheel <= wdata[SYNC_MISS_W-1:0];
      if (hit(SEL_CHAN_THRESH)) thresh_channel <= wdata[SYNC_THRESH_W-1:0];
    end
  end

  // Abort and halt release
  logic abort_pulse;
  logic [RING_INDEX_W-1:0] abort_index;
  logic halt_clear_pulse;

  // Register the abort and halt release pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pulse <= 1'b0;
      abort_index <= '0;
      halt_clear_pulse <= 1'b0;
    end else begin
      abort_pulse <= hit(SEL_ABORT) && wdata[ABORT_VALID];
      if (hit(SEL_ABORT)) abort_index <= wdata[RING_INDEX_W-1:0];
      halt_clear_pulse <= hit(SEL_HALT_CLEAR) && wdata[0] && job.halted;
    end
  end

  // Interrupts
  logic halted_q;
  logic irq_q;
  logic [NUM_IRQ-1:0] irq_events;

  // Collect the interrupt events
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_CPL] = job.cpl_okay_handshake;
    irq_events[IRQ_ERR] = job.err_valid;
    irq_events[IRQ_HALT] = job.halted && !halted_q;
    irq_events[IRQ_SYNC_LOSS] = rx.ev_loss;
    irq_events[IRQ_PARITY] = job.err_valid && (job.err_source == ERR_SRC_PARITY);
  end

  // Update the status, a set wins over a clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      halted_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      halted_q <= job.halted;
      if (hit(SEL_IRQ_STATUS)) irq_status <= (irq_status & ~wdata[NUM_IRQ-1:0]) | irq_events;
      else irq_status <= irq_status | irq_events;
      irq_q <= |(irq_status & irq_enable);
    end
  end

  assign irq = irq_q && rst_n;

  // Write the slot shadows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_shadow <= '0;
    end else begin
      if (hit(SEL_SLOT_K)) slot_shadow[slot_q].k <= wdata[K_W-1:0];
      if (hit(SEL_SLOT_PUNCT)) begin
        slot_shadow[slot_q].punct_period <= wdata[3:0];
        slot_shadow[slot_q].punct_mask   <= wdata[PUNCT_MASK_LSB+:2*PUNCT_P_MAX];
      end
      if (hit(SEL_SLOT_QPP_F1)) slot_shadow[slot_q].qpp_f1 <= wdata[N_W-1:0];
      if (hit(SEL_SLOT_QPP_F2)) slot_shadow[slot_q].qpp_f2 <= wdata[N_W-1:0];
      if (hit(SEL_SLOT_CRC)) slot_shadow[slot_q].crc_len <= crc_len_e'(wdata[1:0]);
      if (hit(SEL_SLOT_POLY)) slot_shadow[slot_q].crc_poly <= wdata;
      if (hit(SEL_SLOT_OPTIONS)) begin
        slot_shadow[slot_q].scale <= wdata[SCALE_W-1:0];
        slot_shadow[slot_q].algorithm <= algorithm_e'(wdata[OPTIONS_ALGORITHM+:ALGORITHM_W]);
      end
    end
  end

  // Slot commits
  logic [SLOT_INDEX_W-1:0] next_slot;
  slot_cfg_t commit_cfg;
  logic [CRC_MAX_W-1:0] poly_mask;
  logic frame_shape_changed;

  // Pick the lowest waiting slot and mask its polynomial
  always_comb begin
    next_slot = '0;
    for (int n = SLOTS - 1; n >= 0; n--) begin
      if (slot_request[n]) next_slot = SLOT_INDEX_W'(n);
    end
    commit_cfg = slot_shadow[commit_slot];
    case (commit_cfg.crc_len)
      CRC_16:  poly_mask = 32'h0000_FFFF;
      CRC_24:  poly_mask = 32'h00FF_FFFF;
      CRC_32:  poly_mask = 32'hFFFF_FFFF;
      default: poly_mask = '0;
    endcase
  end

  // Only K, the period and the mask shape a captured frame, so only they retire its generation
  assign frame_shape_changed = (commit_cfg.k != slot_active[commit_slot].k) ||
      (commit_cfg.punct_period != slot_active[commit_slot].punct_period) ||
      (commit_cfg.punct_mask != slot_active[commit_slot].punct_mask);

  // Queue commit requests and copy each result into the active slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_request <= '0;
      commit_running <= 1'b0;
      commit_slot <= '0;
      slot_active <= '0;
      slot_derived <= '0;
      slot_committed <= '0;
    end else begin
      if (commit_start) begin
        commit_running <= 1'b1;
        commit_slot <= next_slot;
      end
      for (int n = 0; n < SLOTS; n++) begin
        if (commit_start && next_slot == SLOT_INDEX_W'(n)) slot_request[n] <= 1'b0;
        if (hit(SEL_SLOT_COMMIT) && wdata[0] && slot_q == SLOT_INDEX_W'(n)) slot_request[n] <= 1'b1;
      end
      if (commit_done) begin
        commit_running <= 1'b0;
        slot_active[commit_slot] <= commit_cfg;
        slot_active[commit_slot].crc_poly <= commit_cfg.crc_poly & poly_mask;
        slot_derived[commit_slot] <= commit_result;
        slot_derived[commit_slot].generation <= slot_derived[commit_slot].generation +
            GEN_W'(frame_shape_changed);
        slot_committed[commit_slot] <= 1'b1;
      end
    end
  end

  // The engine starts one clock after the request is taken, so its slot and shadow are settled
  logic engine_start;
  logic engine_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) engine_start <= 1'b0;
    else engine_start <= commit_start;
  end

  rsc_slot_commit #(
      .S(S)
  ) u_slot_commit (
      .clk(clk),
      .rst_n(rst_n),
      .start(engine_start),
      .cfg(commit_cfg),
      .busy(engine_busy),
      .done(commit_done),
      .derived(commit_result)
  );

  // Write the edge table shadows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outer_rows <= '0;
      inner_rows <= '0;
      nu_outer   <= '0;
      nu_inner   <= '0;
    end else begin
      if (hit(SEL_EDGE_OUTER)) outer_rows[row_q] <= wdata[EDGE_W-1:0];
      if (hit(SEL_EDGE_INNER)) inner_rows[row_q] <= wdata[EDGE_W-1:0];
      if (hit(SEL_TABLE_CFG)) begin
        nu_outer <= wdata[NU_W-1:0];
        nu_inner <= wdata[TABLE_CFG_NU_INNER+:NU_W];
      end
    end
  end

  // Commit the tables, applied only between jobs
  rsc_trellis_commit #(
      .INNER(1'b0)
  ) u_outer_commit (
      .clk(clk),
      .rst_n(rst_n),
      .start(outer_start),
      .nu(nu_outer),
      .edges(outer_rows),
      .apply_ok(!job_active),
      .busy(outer_pending),
      .load(outer_load),
      .trellis(trellis_outer)
  );

  rsc_trellis_commit #(
      .INNER(1'b1)
  ) u_inner_commit (
      .clk(clk),
      .rst_n(rst_n),
      .start(inner_start),
      .nu(nu_inner),
      .edges(inner_rows),
      .apply_ok(!job_active),
      .busy(inner_pending),
      .load(inner_load),
      .trellis(trellis_inner)
  );

  // Statistics and error log
  rsc_regfile_stats #(
      .NUM_COUNTERS(NUM_COUNTERS)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_event(job.cpl_event),
      .cpl_status(job.cpl_status),
      .cpl_iters(job.cpl_iters),
      .ev_frame(rx.ev_frame),
      .ev_flywheel(rx.ev_flywheel),
      .ev_slip(rx.ev_slip),
      .ev_loss(rx.ev_loss),
      .ev_inverted(rx.ev_inverted),
      .ev_overflow(rx.ev_overflow),
      .ev_deskew(rx.ev_deskew),
      .err_valid(job.err_valid),
      .err_source(job.err_source),
      .err_code(job.err_code),
      .err_sq_index(job.err_sq_index),
      .err_tag(job.err_tag),
      .err_addr(job.err_addr),
      .clear(counter_clear),
      .pop(log_pop),
      .clear_dropped(log_clear_dropped),
      .counters(counters),
      .head_source(head_source),
      .head_code(head_code),
      .head_sq_index(head_sq_index),
      .head_tag(head_tag),
      .head_addr(head_addr),
      .level(log_level),
      .dropped(log_dropped)
  );

  // Select the slot the job engine names, a slot past SLOTS reads as never committed
  logic job_slot_ok;
  logic [SLOT_INDEX_W-1:0] job_slot_index;
  slot_derived_t job_slot_der;

  assign job_slot_ok = (32'(cfg.sel_slot) < SLOTS);
  assign job_slot_index = job_slot_ok ? SLOT_INDEX_W'(cfg.sel_slot) : '0;

  // Drive lanes S and up as zero, as the commit engine leaves them, so that their flops drop out
  always_comb begin
    job_slot_der = slot_derived[job_slot_index];
    for (int t = S; t < S_MAX; t++) begin
      job_slot_der.qpp_bank_pi[t] = '0;
      job_slot_der.qpp_bank_delta[t] = '0;
      job_slot_der.rd_step[t] = '0;
      job_slot_der.rd_phase[t] = '0;
      job_slot_der.own_step[t] = '0;
    end
  end

  // Drive the active configuration
  assign cfg.enable = ctrl_enable;
  assign cfg.slot_committed = job_slot_ok && slot_committed[job_slot_index];
  assign cfg.slot_cfg = slot_active[job_slot_index];
  assign cfg.slot_der = job_slot_der;
  assign cfg.trellis_outer = trellis_outer;
  assign cfg.trellis_inner = trellis_inner;
  assign job_active = cfg.job_active;

  // Drive the ring registers
  assign job.sq_base = {sq_base_hi, sq_base_lo, SQ_BASE_ALIGN'(0)};
  assign job.sq_log2_size = sq_log2;
  assign job.sq_tail = sq_tail;
  assign job.cq_base = {cq_base_hi, cq_base_lo, CQ_BASE_ALIGN'(0)};
  assign job.cq_log2_size = cq_log2;
  assign job.cq_head = cq_head;
  assign job.abort_req = abort_pulse;
  assign job.abort_index = abort_index;
  assign job.halt_clear = halt_clear_pulse;

  // Register the receive path configuration
  // The enable is the CTRL bit itself, so that the stream ready signals drop in the cycle after
  // the access cycle.
  logic [SLOT_INDEX_W-1:0] rx_index;

  assign rx_index = SLOT_INDEX_W'(rx_slot);
  assign rx.rx_enable = ctrl_rx_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx.ch_enable <= '0;
      rx.ch_weight <= '0;
      rx.rx_slot <= '0;
      rx.rx_generation <= '0;
      rx.rx_slot_valid <= 1'b0;
      rx.rx_n <= '0;
      rx.rx_w <= '0;
      rx.marker <= '0;
      rx.thresh_acquire <= '0;
      rx.thresh_track <= '0;
      rx.thresh_channel <= '0;
      rx.flywheel_max <= '0;
    end else begin
      rx.ch_enable <= rx_chan_enable;
      rx.ch_weight <= rx_weight;
      rx.rx_slot <= rx_slot;
      rx.rx_generation <= slot_derived[rx_index].generation;
      rx.rx_slot_valid <= slot_committed[rx_index] && slot_derived[rx_index].valid
          && slot_derived[rx_index].s_divides_n;
      rx.rx_n <= slot_derived[rx_index].n;
      rx.rx_w <= slot_derived[rx_index].w;
      rx.marker <= marker;
      rx.thresh_acquire <= thresh_acquire;
      rx.thresh_track <= thresh_track;
      rx.thresh_channel <= thresh_channel;
      rx.flywheel_max <= (flywheel == '0) ? SYNC_MISS_W'(1) : flywheel;
    end
  end

  // Unused inputs
  logic unused_inputs;

  assign unused_inputs = ^{apb_pprot, outer_load, inner_load, engine_busy};

endmodule
