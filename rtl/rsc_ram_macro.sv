// SRAM macro tiling behind the RAM wrapper

module rsc_ram_macro #(
    parameter  int unsigned DEPTH       = 2048,
    parameter  int unsigned WIDTH       = 8,
    parameter  int unsigned PORTS       = 1,
    parameter  bit          COLUMN_TAIL = 1'b0,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk,
    input  logic [PORTS-1:0]             req,
    input  logic [PORTS-1:0]             we,
    input  logic [PORTS-1:0][ADDR_W-1:0] addr,
    input  logic [PORTS-1:0][ WIDTH-1:0] wdata,
    input  logic [PORTS-1:0][ WIDTH-1:0] wmask,
    output logic [PORTS-1:0][ WIDTH-1:0] rdata
);

  // Single-port macros with ready views in the flow, area in square microns
  localparam int unsigned SINGLE_MACROS = 10;
  localparam int unsigned SINGLE_DEPTH[SINGLE_MACROS] = '{
      64,
      256,
      256,
      512,
      1024,
      1024,
      1024,
      2048,
      4096,
      4096
  };
  localparam int unsigned SINGLE_WIDTH[SINGLE_MACROS] = '{64, 48, 64, 64, 8, 16, 64, 64, 8, 16};
  localparam longint unsigned SINGLE_AREA[SINGLE_MACROS] = '{
      50489,
      70850,
      93181,
      150102,
      49419,
      79674,
      263946,
      491634,
      146413,
      257609
  };

  // Dual-port macro with views in the PDK
  localparam int unsigned DUAL_DEPTH = 1024;
  localparam int unsigned DUAL_WIDTH = 16;
  localparam longint unsigned DUAL_AREA = 155154;

  localparam int unsigned NUM_MACROS = (PORTS > 1) ? 1 : SINGLE_MACROS;
  localparam int unsigned MACRO_INDEX_W = $clog2(SINGLE_MACROS);

  function automatic int unsigned macro_depth(logic [MACRO_INDEX_W-1:0] index);
    return (PORTS > 1) ? DUAL_DEPTH : SINGLE_DEPTH[index];
  endfunction

  function automatic int unsigned macro_width(logic [MACRO_INDEX_W-1:0] index);
    return (PORTS > 1) ? DUAL_WIDTH : SINGLE_WIDTH[index];
  endfunction

  function automatic longint unsigned macro_area(logic [MACRO_INDEX_W-1:0] index);
    return (PORTS > 1) ? DUAL_AREA : SINGLE_AREA[index];
  endfunction

  // Leftover words past the last full macro row go to flops when that is smaller than another
  // row of macros. The cap keeps the tail's read mux short and far below the flow's memory limit.
  localparam longint unsigned FLOP_BIT_AREA = 80;
  localparam int unsigned TAIL_MAX_BITS = 1024;

  // With COLUMN_TAIL set, the bits past the last full macro column can also go to a flop column
  // beside the macros, under the same cap. Layouts from NUM_MACROS on are those.
  localparam int unsigned NUM_LAYOUTS = COLUMN_TAIL ? 2 * NUM_MACROS : NUM_MACROS;

  function automatic logic [MACRO_INDEX_W-1:0] layout_macro(int unsigned layout);
    return MACRO_INDEX_W'(layout % NUM_MACROS);
  endfunction

  function automatic int unsigned layout_column_bits(int unsigned layout);
    if (layout < NUM_MACROS) begin
      return 0;
    end
    return WIDTH % macro_width(layout_macro(layout));
  endfunction

  function automatic int unsigned layout_cols(int unsigned layout);
    int unsigned width = macro_width(layout_macro(layout));
    if (layout < NUM_MACROS) begin
      return (WIDTH + width - 1) / width;
    end
    return WIDTH / width;
  endfunction

  function automatic bit layout_valid(int unsigned layout);
    int unsigned cols = layout_cols(layout);
    int unsigned column_bits = layout_column_bits(layout);
    if (layout < NUM_MACROS) begin
      return 1'b1;
    end
    return cols > 0 && column_bits > 0 && DEPTH * column_bits <= TAIL_MAX_BITS;
  endfunction

  function automatic bit layout_has_tail(int unsigned layout);
    int unsigned depth = macro_depth(layout_macro(layout));
    int unsigned macro_bits = WIDTH - layout_column_bits(layout);
    int unsigned full_rows = DEPTH / depth;
    int unsigned tail_words = DEPTH % depth;
    longint unsigned row_area = longint'(layout_cols(layout)) * macro_area(layout_macro(layout));
    longint unsigned tail_area = longint'(tail_words) * macro_bits * FLOP_BIT_AREA;
    return full_rows > 0 && tail_words > 0 && tail_words * macro_bits <= TAIL_MAX_BITS &&
        tail_area < row_area;
  endfunction

  function automatic int unsigned layout_rows(int unsigned layout);
    int unsigned depth = macro_depth(layout_macro(layout));
    int unsigned full_rows = DEPTH / depth;
    if (DEPTH % depth == 0 || layout_has_tail(layout)) begin
      return full_rows;
    end
    return full_rows + 1;
  endfunction

  function automatic longint unsigned layout_area(int unsigned layout);
    logic [MACRO_INDEX_W-1:0] index = layout_macro(layout);
    int unsigned macro_bits = WIDTH - layout_column_bits(layout);
    longint unsigned area = longint'(layout_rows(layout) * layout_cols(layout)) * macro_area(index);
    int unsigned tail_bits = DEPTH % macro_depth(index) * macro_bits;
    if (layout_has_tail(layout)) begin
      area += longint'(tail_bits) * FLOP_BIT_AREA;
    end
    area += longint'(DEPTH * layout_column_bits(layout)) * FLOP_BIT_AREA;
    return area;
  endfunction

  // Pick the smallest layout, the first one on a tie
  function automatic int unsigned best_layout();
    int unsigned best = 0;
    for (int unsigned i = 1; i < NUM_LAYOUTS; i++) begin
      if (layout_valid(i) && layout_area(i) < layout_area(best)) begin
        best = i;
      end
    end
    return best;
  endfunction

  localparam int unsigned CHOICE = best_layout();
  localparam int unsigned CELL_DEPTH = macro_depth(layout_macro(CHOICE));
  localparam int unsigned CELL_WIDTH = macro_width(layout_macro(CHOICE));
  localparam int unsigned CELL_ADDR_W = $clog2(CELL_DEPTH);
  localparam int unsigned COLS = layout_cols(CHOICE);
  localparam int unsigned ROWS = layout_rows(CHOICE);
  localparam int unsigned TAIL = layout_has_tail(CHOICE) ? DEPTH - ROWS * CELL_DEPTH : 0;
  localparam int unsigned TAIL_ADDR_W = (TAIL > 1) ? $clog2(TAIL) : 1;
  localparam int unsigned COLUMN_BITS = layout_column_bits(CHOICE);
  localparam int unsigned MACRO_BITS = WIDTH - COLUMN_BITS;
  localparam int unsigned ROW_W = (ADDR_W > CELL_ADDR_W) ? ADDR_W - CELL_ADDR_W : 1;
  localparam int unsigned PAD_W = COLS * CELL_WIDTH;

  logic [PORTS-1:0][      ROW_W-1:0] row;
  logic [PORTS-1:0][CELL_ADDR_W-1:0] cell_addr;
  logic [PORTS-1:0][      PAD_W-1:0] wdata_pad;
  logic [PORTS-1:0][      PAD_W-1:0] wmask_pad;
  logic [PORTS-1:0][      PAD_W-1:0] rdata_pad;
  logic [PORTS-1:0][      PAD_W-1:0] row_dout    [ROWS];
  logic [PORTS-1:0][      PAD_W-1:0] tail_dout;
  logic [PORTS-1:0][ MACRO_BITS-1:0] macro_wdata;
  logic [PORTS-1:0][ MACRO_BITS-1:0] macro_wmask;
  logic [PORTS-1:0][ MACRO_BITS-1:0] macro_rdata;

  // Split each port's address into macro row and word
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    if (ADDR_W > CELL_ADDR_W) begin : g_row_addr
      assign row[p] = ROW_W'(addr[p] >> CELL_ADDR_W);
    end else begin : g_one_row
      assign row[p] = '0;
    end
    assign cell_addr[p]   = CELL_ADDR_W'(addr[p]);
    assign macro_wdata[p] = wdata[p][MACRO_BITS-1:0];
    assign macro_wmask[p] = wmask[p][MACRO_BITS-1:0];
    assign wdata_pad[p]   = PAD_W'(macro_wdata[p]);
    assign wmask_pad[p]   = PAD_W'(macro_wmask[p]);
  end

`ifndef SYNTHESIS
  // Route a bit flip to the flop column, or to the macro or flop row holding the word. Each cell
  // picks the flip up from an event, because Verilator binds a task call into one instance of a
  // generate loop to the wrong instance.
  bit flip_column;
  int unsigned flip_row;
  int unsigned flip_col;
  int unsigned flip_address;
  int unsigned flip_position;
  event flip_now;

  task automatic flip_bit(input int unsigned address, input int unsigned position);
    flip_column = position >= MACRO_BITS;
    if (flip_column) begin
      flip_address  = address;
      flip_position = position - MACRO_BITS;
    end else begin
      flip_row = address >> CELL_ADDR_W;
      flip_address = address - flip_row * CELL_DEPTH;
      flip_col = position / CELL_WIDTH;
      flip_position = position - flip_col * CELL_WIDTH;
    end
    ->flip_now;
  endtask
`endif

  // Macro rows and columns
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic [PORTS-1:0] men;
    logic [PORTS-1:0] ren;

    always_comb begin
      for (int p = 0; p < PORTS; p++) begin
        men[p] = req[p] && row[p] == ROW_W'(r);
        ren[p] = !we[p];
      end
    end

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [PORTS-1:0][CELL_WIDTH-1:0] cell_din;
      logic [PORTS-1:0][CELL_WIDTH-1:0] cell_bm;
      logic [PORTS-1:0][CELL_WIDTH-1:0] cell_dout;

      for (genvar p = 0; p < PORTS; p++) begin : g_port
        assign cell_din[p] = wdata_pad[p][c*CELL_WIDTH+:CELL_WIDTH];
        assign cell_bm[p] = wmask_pad[p][c*CELL_WIDTH+:CELL_WIDTH];
        assign row_dout[r][p][c*CELL_WIDTH+:CELL_WIDTH] = cell_dout[p];
      end

      rsc_ram_cell #(
          .DEPTH(CELL_DEPTH),
          .WIDTH(CELL_WIDTH),
          .PORTS(PORTS)
      ) u_cell (
          .clk (clk),
          .men (men),
          .wen (we),
          .ren (ren),
          .addr(cell_addr),
          .din (cell_din),
          .bm  (cell_bm),
          .dout(cell_dout)
      );

`ifndef SYNTHESIS
      always @(flip_now) begin
        if (!flip_column && flip_row == r && flip_col == c) begin
          u_cell.flip_bit(flip_address, flip_position);
        end
      end
`endif
    end
  end

  // Flop rows past the last macro row
  if (TAIL > 0) begin : g_tail
    logic [PORTS-1:0] tail_req;
    logic [PORTS-1:0][TAIL_ADDR_W-1:0] tail_addr;
    logic [PORTS-1:0][MACRO_BITS-1:0] tail_rdata;

    always_comb begin
      for (int p = 0; p < PORTS; p++) begin
        tail_req[p]  = req[p] && row[p] == ROW_W'(ROWS);
        tail_addr[p] = TAIL_ADDR_W'(cell_addr[p]);
        tail_dout[p] = PAD_W'(tail_rdata[p]);
      end
    end

    rsc_ram_flops #(
        .DEPTH(TAIL),
        .WIDTH(MACRO_BITS),
        .PORTS(PORTS)
    ) u_tail (
        .clk  (clk),
        .req  (tail_req),
        .we   (we),
        .addr (tail_addr),
        .wdata(macro_wdata),
        .wmask(macro_wmask),
        .rdata(tail_rdata)
    );

`ifndef SYNTHESIS
    always @(flip_now) begin
      if (!flip_column && flip_row == ROWS) begin
        u_tail.flip_bit(flip_address, flip_col * CELL_WIDTH + flip_position);
      end
    end
`endif
  end else begin : g_no_tail
    assign tail_dout = '0;
  end

  // Remember which row each port read and select it
  if (ROWS > 1 || TAIL > 0) begin : g_row_select
    logic [PORTS-1:0][ROW_W-1:0] row_q;

    always_ff @(posedge clk) begin
      for (int p = 0; p < PORTS; p++) begin
        if (req[p] && !we[p]) begin
          row_q[p] <= row[p];
        end
      end
    end

    always_comb begin
      for (int p = 0; p < PORTS; p++) begin
        rdata_pad[p] = tail_dout[p];
        for (int r = 0; r < ROWS; r++) begin
          if (row_q[p] == ROW_W'(r)) begin
            rdata_pad[p] = row_dout[r][p];
          end
        end
      end
    end
  end else begin : g_one_row_select
    logic unused_tail;

    assign rdata_pad   = row_dout[0];
    assign unused_tail = ^tail_dout;
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      macro_rdata[p] = rdata_pad[p][MACRO_BITS-1:0];
    end
  end

  if (PAD_W > MACRO_BITS) begin : g_pad
    logic unused_pad;

    always_comb begin
      unused_pad = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        unused_pad ^= ^rdata_pad[p][PAD_W-1:MACRO_BITS];
      end
    end
  end

  // Flop column beside the macros, over every word
  if (COLUMN_BITS > 0) begin : g_column
    logic [PORTS-1:0][COLUMN_BITS-1:0] column_wdata;
    logic [PORTS-1:0][COLUMN_BITS-1:0] column_wmask;
    logic [PORTS-1:0][COLUMN_BITS-1:0] column_rdata;

    always_comb begin
      for (int p = 0; p < PORTS; p++) begin
        column_wdata[p] = wdata[p][WIDTH-1:MACRO_BITS];
        column_wmask[p] = wmask[p][WIDTH-1:MACRO_BITS];
        rdata[p] = {column_rdata[p], macro_rdata[p]};
      end
    end

    rsc_ram_flops #(
        .DEPTH(DEPTH),
        .WIDTH(COLUMN_BITS),
        .PORTS(PORTS)
    ) u_column (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(column_wdata),
        .wmask(column_wmask),
        .rdata(column_rdata)
    );

`ifndef SYNTHESIS
    always @(flip_now) begin
      if (flip_column) begin
        u_column.flip_bit(flip_address, flip_position);
      end
    end
`endif
  end else begin : g_no_column
    assign rdata = macro_rdata;
  end

endmodule
