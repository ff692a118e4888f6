// Client tag and state banks with the stage 1 way choice
//
// Stage i (the issue register) reads the tag and state banks of one set,
// one bank per way, and a completion writes its tag in its own stage i slot.
// Stage 1 compares the eight tags and picks the hit way, or a victim: the
// first way in I and not busy, else the first way not busy from a rotating
// pointer. Stage 2 decides the state of one way and stage 3 writes it from
// registers, which stage 1 bypasses for the lookups one and two cycles behind.
// After reset we walk every set to zero first.
`include "rk_defs.vh"

module rk_client_lookup #(
    parameter SETS = 512,
    parameter TAG_W = `RK_LINE_ADDR_W - $clog2(SETS),
    parameter ENTRY_W = 20
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_active,

    // Stage i read and tag write
    input wire                    lookup_valid,
    input wire [$clog2(SETS)-1:0] lookup_set,
    input wire [$clog2(SETS)-1:0] lookup_compare_set,
    input wire [       TAG_W-1:0] lookup_tag,
    input wire                    tag_write,
    input wire [             2:0] tag_write_way,

    // Stage 1 compare
    input  wire [          TAG_W-1:0] compare_tag,
    input  wire                       compare_complete,
    input  wire [                2:0] complete_way,
    input  wire                       victim_advance,
    output reg  [`RK_CLIENT_WAYS-1:0] hit_vector,
    output reg  [                2:0] chosen_way,
    output reg                        victim_found,
    output wire [        ENTRY_W-1:0] chosen_entry,
    output wire [          TAG_W-1:0] chosen_tag,

    // Stage 2 state decision
    input wire                    state_write,
    input wire [             2:0] state_write_way,
    input wire [$clog2(SETS)-1:0] state_write_set,
    input wire [     ENTRY_W-1:0] state_write_entry
);

  localparam SET_W = $clog2(SETS);
  localparam WAYS = `RK_CLIENT_WAYS;
  localparam integer LAST_SET_VALUE = SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_VALUE[SET_W-1:0];

  // State entry fields
  localparam BUSY_BIT = 19;
  localparam STATE_HI = 18;
  localparam STATE_LO = 16;

  integer             way;

  // State bank initialization after reset
  reg                 init_active_reg;
  reg     [SET_W-1:0] init_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_set_reg    <= {SET_W{1'b0}};
    end else if (init_active_reg) begin
      init_set_reg <= init_set_reg + 1'b1;
      if (init_set_reg == LAST_SET) begin
        init_active_reg <= 1'b0;
      end
    end
  end

  assign init_active = init_active_reg;

  // Tag banks: read by every lookup, written by a completion in its own slot
  wire [TAG_W-1:0] tag_read[0:WAYS-1];

  genvar bank;
  generate
    for (bank = 0; bank < WAYS; bank = bank + 1) begin : g_tag
      rk_ram_sp #(
          .WIDTH(TAG_W),
          .DEPTH(SETS)
      ) u_tag_ram (
          .clk  (clk),
          .en   (lookup_valid && (!tag_write || (tag_write_way == bank))),
          .we   (tag_write),
          .addr (lookup_set),
          .wdata(lookup_tag),
          .rdata(tag_read[bank])
      );
    end
  endgenerate

  // State banks: read in stage i, written in stage 3 beside a later lookup.
  // Every bank has its own copy of the write enable, set and entry registers,
  // so that no net of the stage 2 decision drives the pins of every macro.
  // The walk after reset goes through the same registers.
  wire [ENTRY_W-1:0] state_read[0:WAYS-1];
  reg  [   WAYS-1:0] bank_write_reg;
  reg  [  SET_W-1:0] bank_write_set_reg  [0:WAYS-1];
  reg  [ENTRY_W-1:0] bank_write_entry_reg[0:WAYS-1];

  generate
    for (bank = 0; bank < WAYS; bank = bank + 1) begin : g_state
      wire bank_load = state_write && (state_write_way == bank);

      always @(posedge clk) begin
        if (!rst_n) begin
          bank_write_reg[bank] <= 1'b0;
        end else begin
          bank_write_reg[bank] <= init_active_reg || bank_load;
        end
      end

      always @(posedge clk) begin
        if (init_active_reg) begin
          bank_write_set_reg[bank]   <= init_set_reg;
          bank_write_entry_reg[bank] <= {ENTRY_W{1'b0}};
        end else if (bank_load) begin
          bank_write_set_reg[bank]   <= state_write_set;
          bank_write_entry_reg[bank] <= state_write_entry;
        end
      end

      rk_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(SETS)
      ) u_state_ram (
          .clk    (clk),
          .wr_en  (bank_write_reg[bank]),
          .wr_addr(bank_write_set_reg[bank]),
          .wr_data(bank_write_entry_reg[bank]),
          .rd_en  (lookup_valid),
          .rd_addr(lookup_set),
          .rd_data(state_read[bank])
      );
    end
  endgenerate

  // Bypass of the stage 3 write. A lookup of the same set that reads the banks
  // in the cycle the write lands, or in the cycle before, gets the old entry,
  // so stage 1 takes the written one instead. Both compares are made a cycle
  // early on copies of the sets, because the banks' address pins load the
  // others and the way choice must not wait for a compare.
  reg               write_valid_reg;
  reg [        2:0] write_way_reg;
  reg [  SET_W-1:0] write_set_reg;
  reg [ENTRY_W-1:0] write_entry_reg;
  reg               bypass_reg;
  reg               early_bypass_reg;
  reg [        2:0] bypass_way_reg;
  reg [ENTRY_W-1:0] bypass_entry_reg;
  reg [ENTRY_W-1:0] state_view       [0:WAYS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg  <= 1'b0;
      bypass_reg       <= 1'b0;
      early_bypass_reg <= 1'b0;
    end else begin
      write_valid_reg  <= state_write && !init_active_reg;
      bypass_reg       <= lookup_valid && write_valid_reg && (write_set_reg == lookup_compare_set);
      early_bypass_reg <= lookup_valid && state_write && !init_active_reg &&
          (state_write_set == lookup_compare_set);
    end
  end

  always @(posedge clk) begin
    if (state_write) begin
      write_way_reg   <= state_write_way;
      write_set_reg   <= state_write_set;
      write_entry_reg <= state_write_entry;
    end
    bypass_way_reg   <= write_way_reg;
    bypass_entry_reg <= write_entry_reg;
  end

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      if (early_bypass_reg && (write_way_reg == way[2:0])) begin
        state_view[way] = write_entry_reg;
      end else if (bypass_reg && (bypass_way_reg == way[2:0])) begin
        state_view[way] = bypass_entry_reg;
      end else begin
        state_view[way] = state_read[way];
      end
    end
  end

  // Stage 1: tag compare and way choice
  reg [WAYS-1:0] free_vector;
  reg [WAYS-1:0] open_vector;
  reg [     2:0] hit_way;
  reg [     2:0] victim_way;
  reg [     2:0] victim_pointer_reg;
  reg [     2:0] candidate;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      hit_vector[way] = (tag_read[way] == compare_tag) &&
          (state_view[way][STATE_HI:STATE_LO] != `RK_MOESI_I);
      free_vector[way] = (state_view[way][STATE_HI:STATE_LO] == `RK_MOESI_I) &&
          !state_view[way][BUSY_BIT];
      open_vector[way] = !state_view[way][BUSY_BIT];
    end
    hit_way = 3'd0;
    for (way = 0; way < WAYS; way = way + 1) begin
      if (hit_vector[way]) begin
        hit_way = hit_way | way[2:0];
      end
    end

    // First free way, else the first open way from the rotating pointer
    victim_way   = 3'd0;
    victim_found = 1'b0;
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      candidate = victim_pointer_reg + way[2:0];
      if (open_vector[candidate]) begin
        victim_way   = candidate;
        victim_found = 1'b1;
      end
    end
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (free_vector[way]) begin
        victim_way = way[2:0];
      end
    end

    if (compare_complete) begin
      chosen_way = complete_way;
    end else if (hit_vector != {WAYS{1'b0}}) begin
      chosen_way = hit_way;
    end else begin
      chosen_way = victim_way;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      victim_pointer_reg <= 3'd0;
    end else if (victim_advance) begin
      victim_pointer_reg <= victim_pointer_reg + 3'd1;
    end
  end

  assign chosen_entry = state_view[chosen_way];
  assign chosen_tag   = tag_read[chosen_way];

endmodule
