// Statistics counters and error log

module rsc_regfile_stats
  import rsc_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 15
) (
    input logic clk,
    input logic rst_n,

    // Completion and receive events
    input logic              cpl_event,
    input logic [       7:0] cpl_status,
    input logic [ITER_W-1:0] cpl_iters,
    input logic              ev_frame,
    input logic              ev_flywheel,
    input logic              ev_slip,
    input logic              ev_loss,
    input logic              ev_inverted,
    input logic              ev_overflow,
    input logic              ev_deskew,

    // Error reports
    input logic                    err_valid,
    input logic [             3:0] err_source,
    input logic [             7:0] err_code,
    input logic [RING_INDEX_W-1:0] err_sq_index,
    input logic [            31:0] err_tag,
    input logic [  AXI_ADDR_W-1:0] err_addr,

    // Register side
    input  logic [           NUM_COUNTERS-1:0]             clear,
    input  logic                                           pop,
    input  logic                                           clear_dropped,
    output logic [           NUM_COUNTERS-1:0][STAT_W-1:0] counters,
    output logic [                        3:0]             head_source,
    output logic [                        7:0]             head_code,
    output logic [           RING_INDEX_W-1:0]             head_sq_index,
    output logic [                       31:0]             head_tag,
    output logic [             AXI_ADDR_W-1:0]             head_addr,
    output logic [$clog2(ERR_LOG_DEPTH+1)-1:0]             level,
    output logic [             ERR_DROP_W-1:0]             dropped
);

  localparam int unsigned COUNTER_FRAMES = NUM_STATUS;
  localparam int unsigned COUNTER_ITERATIONS = NUM_STATUS + 6;
  localparam int unsigned COUNTER_DESKEWS = NUM_STATUS + 7;
  localparam int unsigned PTR_W = $clog2(ERR_LOG_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(ERR_LOG_DEPTH + 1);

  // Event registers
  logic cpl_q;
  logic [7:0] status_q;
  logic [ITER_W-1:0] iters_q;
  logic [5:0] rx_events_q;
  logic deskew_q;
  logic err_q;
  logic [3:0] source_q;
  logic [7:0] code_q;
  logic [RING_INDEX_W-1:0] sq_index_q;
  logic [31:0] tag_q;
  logic [AXI_ADDR_W-1:0] addr_q;

  // Register the incoming events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_q <= 1'b0;
      status_q <= '0;
      iters_q <= '0;
      rx_events_q <= '0;
      deskew_q <= 1'b0;
      err_q <= 1'b0;
      source_q <= '0;
      code_q <= '0;
      sq_index_q <= '0;
      tag_q <= '0;
      addr_q <= '0;
    end else begin
      cpl_q <= cpl_event;
      status_q <= cpl_status;
      iters_q <= cpl_iters;
      rx_events_q <= {ev_overflow, ev_inverted, ev_loss, ev_slip, ev_flywheel, ev_frame};
      deskew_q <= ev_deskew;
      err_q <= err_valid;
      source_q <= err_source;
      code_q <= err_code;
      sq_index_q <= err_sq_index;
      tag_q <= err_tag;
      addr_q <= err_addr;
    end
  end

  // Counter increments
  logic [NUM_COUNTERS-1:0][ITER_W-1:0] increment;

  // Pick each counter's increment
  always_comb begin
    increment = '0;
    for (int i = 0; i < NUM_STATUS; i++) begin
      increment[i] = ITER_W'(cpl_q && (status_q == 8'(i)));
    end
    for (int i = 0; i < 6; i++) begin
      increment[COUNTER_FRAMES+i] = ITER_W'(rx_events_q[i]);
    end
    increment[COUNTER_ITERATIONS] = cpl_q ? iters_q : '0;
    increment[COUNTER_DESKEWS] = ITER_W'(deskew_q);
  end

  // Count with saturation. A clear in the same clock as an event keeps the event.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        logic [STAT_W:0] sum;
        sum = {1'b0, counters[i]} + (STAT_W + 1)'(increment[i]);
        if (clear[i]) counters[i] <= STAT_W'(increment[i]);
        else if (sum[STAT_W]) counters[i] <= '1;
        else counters[i] <= sum[STAT_W-1:0];
      end
    end
  end

  // Error log FIFO
  typedef struct packed {
    logic [3:0] source;
    logic [7:0] code;
    logic [RING_INDEX_W-1:0] sq_index;
    logic [31:0] tag;
    logic [AXI_ADDR_W-1:0] addr;
  } err_entry_t;

  err_entry_t [ERR_LOG_DEPTH-1:0] entries;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic do_pop;
  logic do_push;
  logic drop;

  assign do_pop = pop && (level != '0);
  assign do_push = err_q && ((level != LEVEL_W'(ERR_LOG_DEPTH)) || do_pop);
  assign drop = err_q && !do_push;

  // Push, pop and count the dropped entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries <= '0;
      read_ptr <= '0;
      write_ptr <= '0;
      level <= '0;
      dropped <= '0;
    end else begin
      if (do_push) begin
        entries[write_ptr] <= '{source_q, code_q, sq_index_q, tag_q, addr_q};
        write_ptr <= write_ptr + 1'b1;
      end
      if (do_pop) read_ptr <= read_ptr + 1'b1;
      level <= level + LEVEL_W'(do_push) - LEVEL_W'(do_pop);

      if (clear_dropped) dropped <= ERR_DROP_W'(drop);
      else if (drop && dropped != '1) dropped <= dropped + 1'b1;
    end
  end

  // Show the oldest entry, zero while empty
  always_comb begin
    err_entry_t head;
    head = (level != '0) ? entries[read_ptr] : '0;
    head_source = head.source;
    head_code = head.code;
    head_sq_index = head.sq_index;
    head_tag = head.tag;
    head_addr = head.addr;
  end

endmodule
