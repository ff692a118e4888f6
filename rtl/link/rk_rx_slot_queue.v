// Receive slot queue: four slots in, a window of staged slots out
//
// Slots are kept in four one-slot-wide 1R1W banks, slot address modulo four
// picking the bank, so the four consecutive slots of a write or a read touch
// each bank once. A small flop stage in front of the reader holds the oldest
// slots, and while the banks are empty incoming slots go straight into it,
// which keeps an empty queue to one cycle from input to window. Only the low
// SLOT_W bits of each slot are kept.
`include "rk_defs.vh"

module rk_rx_slot_queue #(
    parameter DEPTH       = 256,
    parameter STAGE_DEPTH = 8,
    parameter WINDOW      = 1,
    parameter SLOT_W      = `RK_SLOT_W
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             flush,
    input  wire [     `RK_SLOT_COUNT_W-1:0] in_count,
    input  wire [        `RK_PAYLOAD_W-1:0] in_slots,
    output wire [$clog2(STAGE_DEPTH+1)-1:0] stage_count,
    output wire [        WINDOW*SLOT_W-1:0] window,
    input  wire [     `RK_SLOT_COUNT_W-1:0] pop_count
);

  localparam BANKS = `RK_SLOTS;
  localparam BANK_DEPTH = DEPTH / BANKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam STAGE_POINTER_W = $clog2(STAGE_DEPTH);
  localparam STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam integer STAGE_ROOM_VALUE = STAGE_DEPTH - `RK_SLOTS;
  localparam [STAGE_COUNT_W-1:0] STAGE_ROOM = STAGE_ROOM_VALUE[STAGE_COUNT_W-1:0];

  reg  [          ADDR_W-1:0] ram_write_pointer_reg;
  reg  [          ADDR_W-1:0] ram_read_pointer_reg;
  reg  [         COUNT_W-1:0] ram_count_reg;
  reg  [`RK_SLOT_COUNT_W-1:0] landing_count_reg;
  reg  [                 1:0] landing_rotation_reg;
  reg  [          SLOT_W-1:0] stage                   [0:STAGE_DEPTH-1];
  reg  [ STAGE_POINTER_W-1:0] stage_write_pointer_reg;
  reg  [ STAGE_POINTER_W-1:0] stage_read_pointer_reg;
  reg  [   STAGE_COUNT_W-1:0] stage_count_reg;

  wire                        bypass;
  wire                        ram_write;
  wire                        ram_read;
  wire [`RK_SLOT_COUNT_W-1:0] read_count;
  wire [    BANKS*SLOT_W-1:0] in_fields;
  wire [    BANKS*SLOT_W-1:0] bank_read_data;
  wire [    BANKS*SLOT_W-1:0] landing_slots;
  wire [`RK_SLOT_COUNT_W-1:0] push_count;
  wire [    BANKS*SLOT_W-1:0] push_slots;
  wire [         COUNT_W-1:0] write_count;

  // Straight into the stage while nothing older sits in the banks
  assign bypass = (ram_count_reg == {COUNT_W{1'b0}}) && (landing_count_reg == 3'd0) &&
      (stage_count_reg <= STAGE_ROOM);
  assign ram_write = !bypass && (in_count != 3'd0);

  // Read four slots ahead when the stage has room for them
  assign ram_read = (ram_count_reg != {COUNT_W{1'b0}}) &&
      ((stage_count_reg + {{(STAGE_COUNT_W - 3) {1'b0}}, landing_count_reg}) <= STAGE_ROOM);
  assign read_count = !ram_read ? 3'd0 :
      (ram_count_reg >= `RK_SLOTS) ? 3'd4 : ram_count_reg[`RK_SLOT_COUNT_W-1:0];
  assign write_count = ram_write ? {{(COUNT_W - 3) {1'b0}}, in_count} : {COUNT_W{1'b0}};

  // Banks
  wire [BANKS-1:0] write_below;
  wire [BANKS-1:0] read_below;

  assign write_below = (4'd1 << ram_write_pointer_reg[1:0]) - 4'd1;
  assign read_below  = (4'd1 << ram_read_pointer_reg[1:0]) - 4'd1;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [       1:0] write_index;
      wire [       1:0] read_index;
      wire [ADDR_W-3:0] write_row;
      wire [ADDR_W-3:0] read_row;
      wire [       1:0] landing_index;

      assign write_index = bank[1:0] - ram_write_pointer_reg[1:0];
      assign read_index = bank[1:0] - ram_read_pointer_reg[1:0];

      // Banks below the pointer's own take the next row
      assign write_row = ram_write_pointer_reg[ADDR_W-1:2] +
          {{(ADDR_W - 3) {1'b0}}, write_below[bank]};
      assign read_row = ram_read_pointer_reg[ADDR_W-1:2] +
          {{(ADDR_W - 3) {1'b0}}, read_below[bank]};

      assign in_fields[bank*SLOT_W+:SLOT_W] = in_slots[bank*`RK_SLOT_W+:SLOT_W];

      rk_ram_1r1w #(
          .WIDTH(SLOT_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk    (clk),
          .wr_en  (ram_write && ({1'b0, write_index} < in_count)),
          .wr_addr(write_row),
          .wr_data(in_fields[write_index*SLOT_W+:SLOT_W]),
          .rd_en  ({1'b0, read_index} < read_count),
          .rd_addr(read_row),
          .rd_data(bank_read_data[bank*SLOT_W+:SLOT_W])
      );

      // Slot order of the reads landing now
      assign landing_index = landing_rotation_reg + bank[1:0];
      assign landing_slots[bank*SLOT_W+:SLOT_W] = bank_read_data[landing_index*SLOT_W+:SLOT_W];
    end
  endgenerate

  // Bank pointers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ram_write_pointer_reg <= {ADDR_W{1'b0}};
      ram_read_pointer_reg  <= {ADDR_W{1'b0}};
      ram_count_reg         <= {COUNT_W{1'b0}};
      landing_count_reg     <= 3'd0;
      landing_rotation_reg  <= 2'd0;
    end else begin
      ram_write_pointer_reg <= ram_write_pointer_reg + write_count[ADDR_W-1:0];
      ram_read_pointer_reg  <= ram_read_pointer_reg + {{(ADDR_W - 3) {1'b0}}, read_count};
      ram_count_reg         <= ram_count_reg + write_count - {{(COUNT_W - 3) {1'b0}}, read_count};
      landing_count_reg     <= read_count;
      landing_rotation_reg  <= ram_read_pointer_reg[1:0];
    end
  end

  // Stage
  assign push_count = bypass ? in_count : landing_count_reg;
  assign push_slots = bypass ? in_fields : landing_slots;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_write_pointer_reg <= {STAGE_POINTER_W{1'b0}};
      stage_read_pointer_reg  <= {STAGE_POINTER_W{1'b0}};
      stage_count_reg         <= {STAGE_COUNT_W{1'b0}};
    end else begin
      stage_write_pointer_reg <= stage_write_pointer_reg +
          {{(STAGE_POINTER_W - 3) {1'b0}}, push_count};
      stage_read_pointer_reg <= stage_read_pointer_reg +
          {{(STAGE_POINTER_W - 3) {1'b0}}, pop_count};
      stage_count_reg <= stage_count_reg + {{(STAGE_COUNT_W - 3) {1'b0}}, push_count} -
          {{(STAGE_COUNT_W - 3) {1'b0}}, pop_count};
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < STAGE_DEPTH; entry = entry + 1) begin : g_stage
      wire [STAGE_POINTER_W-1:0] push_index;
      assign push_index = entry[STAGE_POINTER_W-1:0] - stage_write_pointer_reg;
      always @(posedge clk) begin
        if (push_index < {{(STAGE_POINTER_W - 3) {1'b0}}, push_count}) begin
          stage[entry] <= push_slots[push_index[1:0]*SLOT_W+:SLOT_W];
        end
      end
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < WINDOW; slot = slot + 1) begin : g_window
      wire [STAGE_POINTER_W-1:0] window_index;
      assign window_index = stage_read_pointer_reg + slot[STAGE_POINTER_W-1:0];
      assign window[slot*SLOT_W+:SLOT_W] = stage[window_index];
    end
  endgenerate

  assign stage_count = stage_count_reg;

  generate
    if (SLOT_W < `RK_SLOT_W) begin : g_dropped
      wire unused_fields = &{1'b0, in_slots};
    end
  endgenerate

endmodule
