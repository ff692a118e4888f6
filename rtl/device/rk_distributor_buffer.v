// Read data buffer: ReadData intake and the eight sector banks
//
// Each MSHR owns one 128-byte slot, stored as one row in each of eight
// sector-wide one-read one-write banks (bank k holds sector k). A ReadData
// beat is registered, then each of its up to four sectors is steered to its
// own bank by its rank in the packet's mask. A beat never carries one sector
// twice, so every bank sees at most one write per cycle and the write ports
// never back-pressure the data channel. The R side reads through the
// separate read ports.
`include "rk_defs.vh"

module rk_distributor_buffer #(
    parameter MSHRS = `RK_MSHRS
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                link_up,
    input  wire                                link_down,
    // ReadData in
    input  wire                                s_dat_valid,
    output wire                                s_dat_ready,
    input  wire [              `RK_SLOT_W-1:0] s_dat_header,
    input  wire [           `RK_PAYLOAD_W-1:0] s_dat_data,
    input  wire [        `RK_SLOT_COUNT_W-1:0] s_dat_count,
    input  wire                                s_dat_last,
    // Sectors written this cycle
    output wire                                beat_valid,
    output wire [           $clog2(MSHRS)-1:0] beat_mshr,
    output wire [              `RK_MASK_W-1:0] beat_sectors,
    output wire [              `RK_MASK_W-1:0] beat_mask,
    output wire                                beat_error,
    output wire                                beat_last,
    // Bank read ports
    input  wire [             `RK_SECTORS-1:0] read_enable,
    input  wire [           $clog2(MSHRS)-1:0] read_mshr,
    output wire [`RK_SECTORS*`RK_SECTOR_W-1:0] read_data
);

  localparam SECTORS = `RK_SECTORS;
  localparam SECTOR_W = `RK_SECTOR_W;
  localparam SECTOR_IDX_W = `RK_SECTOR_IDX_W;
  localparam MSHR_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam SLOT_IDX_W = `RK_SLOT_IDX_W;
  localparam COUNT_W = `RK_SLOT_COUNT_W;
  localparam PAYLOAD_W = `RK_PAYLOAD_W;
  localparam TAG_W = `RK_TAG_W;
  localparam TAG_TOP = 27;

  reg                  enable_reg;
  reg                  second_beat_reg;
  reg                  stage_valid_reg;
  reg  [   MSHR_W-1:0] stage_mshr_reg;
  reg  [   MASK_W-1:0] stage_mask_reg;
  reg                  stage_error_reg;
  reg                  stage_last_reg;
  reg                  stage_second_reg;
  reg  [  COUNT_W-1:0] stage_count_reg;
  reg  [PAYLOAD_W-1:0] stage_data_reg;

  wire                 accept;
  wire [    TAG_W-1:0] header_tag;
  wire                 is_read_data;

  // Ready only from the second cycle after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= 1'b1;
    end
  end

  assign s_dat_ready = enable_reg;
  assign accept = s_dat_valid && enable_reg;
  assign header_tag = s_dat_header[`RK_HDR_TAG];
  assign is_read_data = (s_dat_header[`RK_HDR_OPCODE] == `RK_OP_READ_DATA);

  // Beat position within the packet
  always @(posedge clk) begin
    if (!rst_n || link_down || !link_up) begin
      second_beat_reg <= 1'b0;
    end else if (accept) begin
      second_beat_reg <= !s_dat_last;
    end
  end

  // Intake stage
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= accept && is_read_data;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      stage_mshr_reg   <= header_tag[MSHR_W-1:0];
      stage_mask_reg   <= s_dat_header[`RK_HDR_MASK];
      stage_error_reg  <= (s_dat_header[`RK_HDR_ERR] != `RK_ERR_OK);
      stage_last_reg   <= s_dat_last;
      stage_second_reg <= second_beat_reg;
      stage_count_reg  <= s_dat_count;
      stage_data_reg   <= s_dat_data;
    end
  end

  // Sector routing by rank in the mask
  reg     [SECTOR_IDX_W-1:0] rank         [0:SECTORS-1];
  reg     [      MASK_W-1:0] sectors_here;
  wire    [     SECTORS-1:0] bank_write;
  wire    [    SECTOR_W-1:0] bank_data    [0:SECTORS-1];

  integer                    k;
  always @(*) begin
    rank[0] = {SECTOR_IDX_W{1'b0}};
    for (k = 1; k < SECTORS; k = k + 1) begin
      rank[k] = rank[k-1] + {{(SECTOR_IDX_W - 1) {1'b0}}, stage_mask_reg[k-1]};
    end
    for (k = 0; k < SECTORS; k = k + 1) begin
      sectors_here[k] = stage_mask_reg[k] && (rank[k][SECTOR_IDX_W-1] == stage_second_reg) &&
          ({1'b0, rank[k][SLOT_IDX_W-1:0]} < stage_count_reg);
    end
  end

  assign bank_write = stage_valid_reg ? sectors_here : {SECTORS{1'b0}};

  genvar bank;
  generate
    for (bank = 0; bank < SECTORS; bank = bank + 1) begin : g_bank
      wire [SLOT_IDX_W-1:0] slot = rank[bank][SLOT_IDX_W-1:0];

      assign bank_data[bank] = stage_data_reg[slot*SECTOR_W+:SECTOR_W];

      rk_ram_1r1w #(
          .WIDTH(SECTOR_W),
          .DEPTH(MSHRS)
      ) u_bank (
          .clk    (clk),
          .wr_en  (bank_write[bank]),
          .wr_addr(stage_mshr_reg),
          .wr_data(bank_data[bank]),
          .rd_en  (read_enable[bank]),
          .rd_addr(read_mshr),
          .rd_data(read_data[bank*SECTOR_W+:SECTOR_W])
      );
    end
  endgenerate

  assign beat_valid   = stage_valid_reg;
  assign beat_mshr    = stage_mshr_reg;
  assign beat_sectors = sectors_here;
  assign beat_mask    = stage_mask_reg;
  assign beat_error   = stage_error_reg;
  assign beat_last    = stage_last_reg;

  // Header fields a ReadData does not use
  wire unused_header = &{1'b0, s_dat_header[`RK_SLOT_W-1:TAG_TOP+1], header_tag[TAG_W-1:MSHR_W]};

endmodule
