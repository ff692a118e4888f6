// Client data banks, one per sector, with the write merge
//
// Stage 2 of the pipeline reads the banks of one way, stage 3 merges write
// bytes into what was read, and stage 4 writes the merged sectors back. A
// write one cycle behind a merge of its line takes the sectors that merge
// wrote from stage 4, since it read them before they landed. A
// write-miss completion with whole sectors only writes them in stage 2
// instead. The two fill lanes write their four banks in any cycle that
// stages 2 and 4 leave them free.
`include "rk_defs.vh"

module rk_client_data #(
    parameter SETS = 512
) (
    input wire clk,
    input wire rst_n,

    // Stage 2 read
    input  wire [  `RK_MASK_W-1:0] read_banks,
    input  wire [$clog2(SETS)-1:0] read_set,
    input  wire [             2:0] read_way,
    output wire [  `RK_LINE_W-1:0] read_data,

    // Stage 2 write of whole sectors
    input wire [`RK_MASK_W-1:0] store_banks,
    input wire [`RK_LINE_W-1:0] store_data,

    // Stage 3 merge
    input wire                      merge_valid,
    input wire [    `RK_MASK_W-1:0] merge_banks,
    input wire [  $clog2(SETS)-1:0] merge_set,
    input wire [               2:0] merge_way,
    input wire [`RK_LINE_BYTES-1:0] merge_enables,
    input wire [    `RK_LINE_W-1:0] merge_data,
    input wire [    `RK_MASK_W-1:0] merge_forward,

    // Banks written back in this cycle
    output wire [`RK_MASK_W-1:0] write_banks,

    // Fill lanes
    input  wire [               1:0] fill_valid,
    output wire [               1:0] fill_grant,
    input  wire [2*$clog2(SETS)-1:0] fill_set,
    input  wire [               5:0] fill_way,
    input  wire [    `RK_MASK_W-1:0] fill_banks,
    input  wire [    `RK_LINE_W-1:0] fill_data
);

  localparam SET_W = $clog2(SETS);
  localparam WAYS = `RK_CLIENT_WAYS;
  localparam SECTORS = `RK_SECTORS;
  localparam SECTOR_W = `RK_SECTOR_W;
  localparam HALF = `RK_FAB_HALF_SECTORS;

  reg                   s4_write_reg;
  reg  [`RK_MASK_W-1:0] s4_mask_reg;
  reg  [     SET_W-1:0] s4_set_reg;
  reg  [           2:0] s4_way_reg;
  reg  [`RK_LINE_W-1:0] s4_data_reg;
  wire [`RK_MASK_W-1:0] s4_banks = s4_write_reg ? s4_mask_reg : {`RK_MASK_W{1'b0}};
  wire [`RK_MASK_W-1:0] banks_taken = read_banks | store_banks | s4_banks;

  assign write_banks = s4_banks;
  wire [SECTOR_W-1:0] bank_read_data[0:SECTORS-1];

  // Each fill lane waits only for its own four banks
  assign fill_grant[0] = fill_valid[0] &&
      ((fill_banks[HALF-1:0] & banks_taken[HALF-1:0]) == {HALF{1'b0}});
  assign fill_grant[1] = fill_valid[1] &&
      ((fill_banks[2*HALF-1:HALF] & banks_taken[2*HALF-1:HALF]) == {HALF{1'b0}});

  genvar bank;
  generate
    for (bank = 0; bank < SECTORS; bank = bank + 1) begin : g_data
      localparam LANE = bank / HALF;
      wire fill_here = fill_grant[LANE] && fill_banks[bank];
      rk_ram_sp #(
          .WIDTH(SECTOR_W),
          .DEPTH(SETS * WAYS)
      ) u_data_ram (
          .clk(clk),
          .en(read_banks[bank] || store_banks[bank] || s4_banks[bank] || fill_here),
          .we(store_banks[bank] || s4_banks[bank] || fill_here),
          .addr (s4_banks[bank] ? {s4_set_reg, s4_way_reg} :
                 (fill_here ? {fill_set[LANE*SET_W+:SET_W], fill_way[LANE*3+:3]} :
                  {read_set, read_way})),
          .wdata(s4_banks[bank] ? s4_data_reg[bank*SECTOR_W+:SECTOR_W] :
                 (store_banks[bank] ? store_data[bank*SECTOR_W+:SECTOR_W] :
                  fill_data[bank*SECTOR_W+:SECTOR_W])),
          .rdata(bank_read_data[bank])
      );
      assign read_data[bank*SECTOR_W+:SECTOR_W] = bank_read_data[bank];
    end
  endgenerate

  // Stage 3: byte merge into the sectors just read, or into those of the
  // merge ahead
  reg     [`RK_LINE_W-1:0] merge_base;
  reg     [`RK_LINE_W-1:0] merged;
  integer                  sector_index;
  integer                  byte_index;

  always @(*) begin
    for (sector_index = 0; sector_index < SECTORS; sector_index = sector_index + 1) begin
      merge_base[sector_index*SECTOR_W+:SECTOR_W] = merge_forward[sector_index] ?
          s4_data_reg[sector_index*SECTOR_W+:SECTOR_W] : read_data[sector_index*SECTOR_W+:SECTOR_W];
    end
    for (byte_index = 0; byte_index < `RK_LINE_BYTES; byte_index = byte_index + 1) begin
      merged[byte_index*8+:8] = merge_enables[byte_index] ? merge_data[byte_index*8+:8] :
          merge_base[byte_index*8+:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_write_reg <= 1'b0;
    end else begin
      s4_write_reg <= merge_valid;
    end
  end

  always @(posedge clk) begin
    if (merge_valid) begin
      s4_mask_reg <= merge_banks;
      s4_set_reg  <= merge_set;
      s4_way_reg  <= merge_way;
      s4_data_reg <= merged;
    end
  end

endmodule
