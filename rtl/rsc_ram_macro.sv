// SRAM macro tiling behind the RAM wrapper

module rsc_ram_macro #(
    parameter  int unsigned DEPTH       = 2048,
    parameter  int unsigned WIDTH       = 8,
    parameter  bit          COLUMN_TAIL = 1'b0,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  // Macros with ready views in the flow, area in square microns
  localparam int unsigned NUM_MACROS = 10;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{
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
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{64, 48, 64, 64, 8, 16, 64, 64, 8, 16};
  localparam longint unsigned MACRO_AREA[NUM_MACROS] = '{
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

  // Leftover words past the last full macro row go to flops when that is smaller than another
  // row of macros. The cap keeps the tail's read mux short and far below the flow's memory limit.
  localparam longint unsigned FLOP_BIT_AREA = 80;
  localparam int unsigned TAIL_MAX_BITS = 1024;

  // With COLUMN_TAIL set, the bits past the last full macro column can also go to a flop column
  // beside the macros, under the same cap. Layouts from NUM_MACROS on are those.
  localparam int unsigned NUM_LAYOUTS = COLUMN_TAIL ? 2 * NUM_MACROS : NUM_MACROS;

  localparam int unsigned MACRO_INDEX_W = $clog2(NUM_MACROS);

  function automatic logic [MACRO_INDEX_W-1:0] layout_macro(int unsigned layout);
    return MACRO_INDEX_W'(layout % NUM_MACROS);
  endfunction

  function automatic int unsigned layout_column_bits(int unsigned layout);
    if (layout < NUM_MACROS) begin
      return 0;
    end
    return WIDTH % MACRO_WIDTH[layout_macro(layout)];
  endfunction

  function automatic int unsigned layout_cols(int unsigned layout);
    logic [MACRO_INDEX_W-1:0] index = layout_macro(layout);
    if (layout < NUM_MACROS) begin
      return (WIDTH + MACRO_WIDTH[index] - 1) / MACRO_WIDTH[index];
    end
    return WIDTH / MACRO_WIDTH[index];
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
    logic [MACRO_INDEX_W-1:0] index = layout_macro(layout);
    int unsigned macro_bits = WIDTH - layout_column_bits(layout);
    int unsigned full_rows = DEPTH / MACRO_DEPTH[index];
    int unsigned tail_words = DEPTH % MACRO_DEPTH[index];
    longint unsigned row_area = longint'(layout_cols(layout)) * MACRO_AREA[index];
    longint unsigned tail_area = longint'(tail_words) * macro_bits * FLOP_BIT_AREA;
    return full_rows > 0 && tail_words > 0 && tail_words * macro_bits <= TAIL_MAX_BITS &&
        tail_area < row_area;
  endfunction

  function automatic int unsigned layout_rows(int unsigned layout);
    logic [MACRO_INDEX_W-1:0] index = layout_macro(layout);
    int unsigned full_rows = DEPTH / MACRO_DEPTH[index];
    if (DEPTH % MACRO_DEPTH[index] == 0 || layout_has_tail(layout)) begin
      return full_rows;
    end
    return full_rows + 1;
  endfunction

  function automatic longint unsigned layout_area(int unsigned layout);
    logic [MACRO_INDEX_W-1:0] index = layout_macro(layout);
    int unsigned macro_bits = WIDTH - layout_column_bits(layout);
    longint unsigned area = longint'(layout_rows(layout) * layout_cols(layout)) * MACRO_AREA[index];
    int unsigned tail_bits = DEPTH % MACRO_DEPTH[index] * macro_bits;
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
  localparam int unsigned CELL_DEPTH = MACRO_DEPTH[layout_macro(CHOICE)];
  localparam int unsigned CELL_WIDTH = MACRO_WIDTH[layout_macro(CHOICE)];
  localparam int unsigned CELL_ADDR_W = $clog2(CELL_DEPTH);
  localparam int unsigned COLS = layout_cols(CHOICE);
  localparam int unsigned ROWS = layout_rows(CHOICE);
  localparam int unsigned TAIL = layout_has_tail(CHOICE) ? DEPTH - ROWS * CELL_DEPTH : 0;
  localparam int unsigned TAIL_ADDR_W = (TAIL > 1) ? $clog2(TAIL) : 1;
  localparam int unsigned COLUMN_BITS = layout_column_bits(CHOICE);
  localparam int unsigned MACRO_BITS = WIDTH - COLUMN_BITS;
  localparam int unsigned ROW_W = (ADDR_W > CELL_ADDR_W) ? ADDR_W - CELL_ADDR_W : 1;
  localparam int unsigned PAD_W = COLS * CELL_WIDTH;

  logic [      ROW_W-1:0] row;
  logic [CELL_ADDR_W-1:0] cell_addr;
  logic [      PAD_W-1:0] wdata_pad;
  logic [      PAD_W-1:0] wmask_pad;
  logic [      PAD_W-1:0] rdata_pad;
  logic [      PAD_W-1:0] row_dout    [ROWS];
  logic [      PAD_W-1:0] tail_dout;
  logic [ MACRO_BITS-1:0] macro_rdata;

  // Split the address into macro row and word
  if (ADDR_W > CELL_ADDR_W) begin : g_row_addr
    assign row = ROW_W'(addr >> CELL_ADDR_W);
  end else begin : g_one_row
    assign row = '0;
  end
  assign cell_addr = CELL_ADDR_W'(addr);
  assign wdata_pad = PAD_W'(wdata[MACRO_BITS-1:0]);
  assign wmask_pad = PAD_W'(wmask[MACRO_BITS-1:0]);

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
    logic men;

    assign men = req && row == ROW_W'(r);

    for (genvar c = 0; c < COLS; c++) begin : g_col
      rsc_ram_cell #(
          .DEPTH(CELL_DEPTH),
          .WIDTH(CELL_WIDTH)
      ) u_cell (
          .clk (clk),
          .men (men),
          .wen (we),
          .ren (!we),
          .addr(cell_addr),
          .din (wdata_pad[c*CELL_WIDTH+:CELL_WIDTH]),
          .bm  (wmask_pad[c*CELL_WIDTH+:CELL_WIDTH]),
          .dout(row_dout[r][c*CELL_WIDTH+:CELL_WIDTH])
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
    logic tail_req;
    logic [MACRO_BITS-1:0] tail_rdata;

    assign tail_req  = req && row == ROW_W'(ROWS);
    assign tail_dout = PAD_W'(tail_rdata);

    rsc_ram_flops #(
        .DEPTH(TAIL),
        .WIDTH(MACRO_BITS)
    ) u_tail (
        .clk  (clk),
        .req  (tail_req),
        .we   (we),
        .addr (TAIL_ADDR_W'(cell_addr)),
        .wdata(wdata[MACRO_BITS-1:0]),
        .wmask(wmask[MACRO_BITS-1:0]),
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

  // Remember which row was read and select it
  if (ROWS > 1 || TAIL > 0) begin : g_row_select
    logic [ROW_W-1:0] row_q;

    always_ff @(posedge clk) begin
      if (req && !we) begin
        row_q <= row;
      end
    end

    always_comb begin
      rdata_pad = tail_dout;
      for (int r = 0; r < ROWS; r++) begin
        if (row_q == ROW_W'(r)) begin
          rdata_pad = row_dout[r];
        end
      end
    end
  end else begin : g_one_row_select
    logic unused_tail;

    assign rdata_pad   = row_dout[0];
    assign unused_tail = ^tail_dout;
  end

  assign macro_rdata = rdata_pad[MACRO_BITS-1:0];

  if (PAD_W > MACRO_BITS) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata_pad[PAD_W-1:MACRO_BITS];
  end

  // Flop column beside the macros, over every word
  if (COLUMN_BITS > 0) begin : g_column
    logic [COLUMN_BITS-1:0] column_rdata;

    rsc_ram_flops #(
        .DEPTH(DEPTH),
        .WIDTH(COLUMN_BITS)
    ) u_column (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata[WIDTH-1:MACRO_BITS]),
        .wmask(wmask[WIDTH-1:MACRO_BITS]),
        .rdata(column_rdata)
    );

    assign rdata = {column_rdata, macro_rdata};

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
