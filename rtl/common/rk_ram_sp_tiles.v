// Single-port RAM built from PDK macro tiles
//
// We pick the one macro shape whose tiling of WIDTH x DEPTH has the smallest
// footprint, and tile it in width and depth. A macro's read port is undefined
// in a cycle without a read, so the last read is held in hold_reg to keep the
// wrapper's contract that read data holds until the next read. The macros are
// shared out in order among the COPIES copies of en, we and addr.
module rk_ram_sp_tiles #(
    parameter WIDTH  = 128,
    parameter DEPTH  = 256,
    parameter COPIES = 1
) (
    input  wire                            clk,
    input  wire [              COPIES-1:0] en,
    input  wire [              COPIES-1:0] we,
    input  wire [COPIES*$clog2(DEPTH)-1:0] addr,
    input  wire [               WIDTH-1:0] wdata,
    output wire [               WIDTH-1:0] rdata
);

  // Macro shapes
  localparam SHAPE_COUNT = 7;

  function integer shape_depth(input integer shape);
    case (shape)
      0: shape_depth = 256;
      1: shape_depth = 64;
      2: shape_depth = 256;
      3: shape_depth = 256;
      4: shape_depth = 128;
      5: shape_depth = 256;
      default: shape_depth = 2048;
    endcase
  endfunction

  function integer shape_width(input integer shape);
    case (shape)
      0: shape_width = 256;
      1: shape_width = 256;
      2: shape_width = 128;
      3: shape_width = 64;
      4: shape_width = 64;
      5: shape_width = 32;
      default: shape_width = 39;
    endcase
  endfunction

  // Footprint in units of 0.01 um^2, from the macro LEF sizes
  function integer shape_area(input integer shape);
    case (shape)
      0: shape_area = 279300;
      1: shape_area = 155610;
      2: shape_area = 140448;
      3: shape_area = 70224;
      4: shape_area = 36115;
      5: shape_area = 35112;
      default: shape_area = 338698;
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

  reg  [COPIES*FULL_ADDR_WIDTH-1:0] full_addr;
  reg  [            PADDED_WIDTH-1:0] padded_wdata;
  wire [               ROW_WIDTH-1:0] read_row;
  wire [  ROW_SLOTS*PADDED_WIDTH-1:0] tile_rdata;
  wire [                   WIDTH-1:0] selected_rdata;
  reg                                 read_reg;
  reg  [               ROW_WIDTH-1:0] read_row_reg;
  reg  [                   WIDTH-1:0] hold_reg;
  integer                             copy;

  always @(*) begin
    full_addr = {COPIES * FULL_ADDR_WIDTH{1'b0}};
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      full_addr[copy*FULL_ADDR_WIDTH+:ADDR_WIDTH] = addr[copy*ADDR_WIDTH+:ADDR_WIDTH];
    end
    padded_wdata = {PADDED_WIDTH{1'b0}};
    padded_wdata[WIDTH-1:0] = wdata;
  end

  assign read_row = full_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

  genvar row_index;
  genvar column_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      for (
          column_index = 0; column_index < COLUMNS; column_index = column_index + 1
      ) begin : g_column
        localparam COPY = ((row_index * COLUMNS + column_index) * COPIES) / MACROS;

        wire [FULL_ADDR_WIDTH-1:0] copy_addr = full_addr[COPY*FULL_ADDR_WIDTH+:FULL_ADDR_WIDTH];
        wire                       row_select = copy_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == row_index;

        rk_ram_sp_macro #(
            .WIDTH(MACRO_WIDTH),
            .DEPTH(MACRO_DEPTH)
        ) u_macro (
            .clk  (clk),
            .en   (en[COPY] && row_select),
            .we   (we[COPY]),
            .addr (copy_addr[MACRO_ADDR_WIDTH-1:0]),
            .wdata(padded_wdata[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(tile_rdata[(row_index*COLUMNS+column_index)*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row numbers past the last row read zero
    if (ROW_SLOTS > ROWS) begin : g_unused_rows
      assign tile_rdata[ROW_SLOTS*PADDED_WIDTH-1:ROWS*PADDED_WIDTH] = {(ROW_SLOTS - ROWS) * PADDED_WIDTH{1'b0}};
    end
  endgenerate

  // Read data hold, by the first copy
  assign selected_rdata = tile_rdata[read_row_reg*PADDED_WIDTH+:WIDTH];

  always @(posedge clk) begin
    read_reg <= en[0] && !we[0];
    if (en[0] && !we[0]) begin
      read_row_reg <= read_row;
    end
    if (read_reg) begin
      hold_reg <= selected_rdata;
    end
  end

  assign rdata = read_reg ? selected_rdata : hold_reg;

  // Copies past the number of macros drive nothing
  wire unused_ok = &{1'b0, en, we, full_addr};

endmodule
