// One-read one-write RAM built from PDK register-file tiles
//
// We pick the register-file shape whose tiling of WIDTH x DEPTH has the
// smallest footprint. The write and the read each enable only the row of
// tiles they address, so both can go to different rows in one cycle. The
// last read is held in hold_reg because a tile's read port is undefined in a
// cycle without a read. The tiles are shared out in order among the COPIES
// copies of the write address.
module rk_ram_1r1w_tiles #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter COPIES = 1
) (
    input  wire                            clk,
    input  wire                            wr_en,
    input  wire [COPIES*$clog2(DEPTH)-1:0] wr_addr,
    input  wire [               WIDTH-1:0] wr_data,
    input  wire                            rd_en,
    input  wire [       $clog2(DEPTH)-1:0] rd_addr,
    output wire [               WIDTH-1:0] rd_data
);

  // Register-file shapes
  //
  // fakeregfile_128x64 is left out although it is the densest. Its M4 supply
  // straps end 24 nm from the signal pins, where wide M4 needs 72 nm, so the
  // router can't reach the pins beside a strap without a DRC violation.
  localparam SHAPE_COUNT = 2;

  function integer shape_depth(input integer shape);
    case (shape)
      0: shape_depth = 64;
      default: shape_depth = 32;
    endcase
  endfunction

  function integer shape_width(input integer shape);
    case (shape)
      0: shape_width = 64;
      default: shape_width = 46;
    endcase
  endfunction

  // Footprint in units of 0.01 um^2, from the macro LEF sizes
  function integer shape_area(input integer shape);
    case (shape)
      0: shape_area = 23408;
      default: shape_area = 10214;
    endcase
  endfunction

  function integer best_shape(input integer width, input integer depth);
    integer shape;
    integer cost;
    integer best_cost;
    begin
      best_shape = 0;
      best_cost  = 0;
      for (shape = 0; shape < SHAPE_COUNT; shape = shape + 1) begin
        cost = ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
            ((width + shape_width(shape) - 1) / shape_width(shape)) * shape_area(shape);
        if (shape == 0 || cost < best_cost) begin
          best_shape = shape;
          best_cost  = cost;
        end
      end
    end
  endfunction

  // Tiling
  localparam SHAPE = best_shape(WIDTH, DEPTH);
  localparam MACRO_DEPTH = shape_depth(SHAPE);
  localparam MACRO_WIDTH = shape_width(SHAPE);
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam FULL_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;
  localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam ROW_SLOTS = 1 << ROW_WIDTH;

  localparam MACROS = ROWS * COLUMNS;

  reg  [COPIES*FULL_ADDR_WIDTH-1:0] full_wr_addr;
  reg  [       FULL_ADDR_WIDTH-1:0] full_rd_addr;
  reg  [          PADDED_WIDTH-1:0] padded_wr_data;
  wire [             ROW_WIDTH-1:0] rd_row;
  wire [ROW_SLOTS*PADDED_WIDTH-1:0] tile_rd_data;
  wire [                 WIDTH-1:0] selected_rd_data;
  reg                               read_reg;
  reg  [             ROW_WIDTH-1:0] read_row_reg;
  reg  [                 WIDTH-1:0] hold_reg;
  integer                           copy;

  always @(*) begin
    full_wr_addr = {COPIES * FULL_ADDR_WIDTH{1'b0}};
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      full_wr_addr[copy*FULL_ADDR_WIDTH+:ADDR_WIDTH] = wr_addr[copy*ADDR_WIDTH+:ADDR_WIDTH];
    end
    full_rd_addr = {FULL_ADDR_WIDTH{1'b0}};
    full_rd_addr[ADDR_WIDTH-1:0] = rd_addr;
    padded_wr_data = {PADDED_WIDTH{1'b0}};
    padded_wr_data[WIDTH-1:0] = wr_data;
  end

  assign rd_row = full_rd_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

  genvar row_index;
  genvar column_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire rd_select;

      assign rd_select = (rd_row == row_index);

      for (
          column_index = 0; column_index < COLUMNS; column_index = column_index + 1
      ) begin : g_column
        localparam COPY = ((row_index * COLUMNS + column_index) * COPIES) / MACROS;

        wire [FULL_ADDR_WIDTH-1:0] copy_wr_addr = full_wr_addr[COPY*FULL_ADDR_WIDTH+:FULL_ADDR_WIDTH];
        wire                       wr_select = copy_wr_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == row_index;

        rk_ram_1r1w_macro #(
            .WIDTH(MACRO_WIDTH),
            .DEPTH(MACRO_DEPTH)
        ) u_macro (
            .clk    (clk),
            .wr_en  (wr_en && wr_select),
            .wr_addr(copy_wr_addr[MACRO_ADDR_WIDTH-1:0]),
            .wr_data(padded_wr_data[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_en  (rd_en && rd_select),
            .rd_addr(full_rd_addr[MACRO_ADDR_WIDTH-1:0]),
            .rd_data(tile_rd_data[(row_index*COLUMNS+column_index)*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row numbers past the last row read zero
    if (ROW_SLOTS > ROWS) begin : g_unused_rows
      assign tile_rd_data[ROW_SLOTS*PADDED_WIDTH-1:ROWS*PADDED_WIDTH] = {(ROW_SLOTS - ROWS) * PADDED_WIDTH{1'b0}};
    end
  endgenerate

  // Read data hold
  assign selected_rd_data = tile_rd_data[read_row_reg*PADDED_WIDTH+:WIDTH];

  always @(posedge clk) begin
    read_reg <= rd_en;
    if (rd_en) begin
      read_row_reg <= rd_row;
    end
    if (read_reg) begin
      hold_reg <= selected_rd_data;
    end
  end

  assign rd_data = read_reg ? selected_rd_data : hold_reg;

  // Copies past the number of macros drive nothing
  wire unused_ok = &{1'b0, full_wr_addr};

endmodule
