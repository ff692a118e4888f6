// Device-range proxy senders for the link's REQ and WRT channels
//
// MemRead and MemClaim headers leave from a one-entry output register. A
// MemWrite reads its line from the write data RAMs (one per half) in the
// cycle after it is picked, packs the sectors of its mask in ascending order
// the cycle after that, and leaves as one or two data beats. Nothing new is
// offered while the link is down, and link_down drops whatever the senders
// hold but have not offered yet, because the tag table marks every unanswered
// request for sending again. A beat already offered stays offered until the
// packer takes it, which it does at once while the link is down.
`include "rk_defs.vh"

module rk_proxy_send #(
    parameter TAGS = `RK_PROXY_TAGS
) (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire link_down,

    // Write data from the home, one half a beat
    input wire                       data_write_valid,
    input wire [`RK_PROXY_TAG_W-1:0] data_write_tag,
    input wire                       data_write_half,
    input wire [ `RK_FAB_DATA_W-1:0] data_write_data,

    // Tag table
    output wire                             req_pick_enable,
    input  wire                             req_pick_valid,
    input  wire [      `RK_PROXY_TAG_W-1:0] req_pick_tag,
    input  wire [                 TAGS-1:0] req_pick_grant,
    output wire                             wrt_pick_enable,
    input  wire                             wrt_pick_valid,
    input  wire [      `RK_PROXY_TAG_W-1:0] wrt_pick_tag,
    input  wire [ TAGS*`RK_LINE_ADDR_W-1:0] tag_line,
    input  wire [      TAGS*`RK_MASK_W-1:0] tag_mask,
    input  wire [TAGS*`RK_PROXY_KIND_W-1:0] tag_kind,

    // Link REQ channel
    output wire                  m_req_valid,
    input  wire                  m_req_ready,
    output wire [`RK_SLOT_W-1:0] m_req_header,

    // Link WRT channel
    output wire                        m_wrt_valid,
    input  wire                        m_wrt_ready,
    output wire [      `RK_SLOT_W-1:0] m_wrt_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_wrt_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_wrt_count,
    output wire                        m_wrt_last
);

  localparam TAG_W = `RK_PROXY_TAG_W;
  localparam [`RK_SLOT_COUNT_W-1:0] HALF_SECTORS = 3'd4;
  localparam [`RK_SECTOR_IDX_W:0] HALF_COUNT = 4'd4;

  function [`RK_SLOT_W-1:0] header;
    input [`RK_OPCODE_W-1:0] opcode;
    input [TAG_W-1:0] tag;
    input [`RK_LINE_ADDR_W-1:0] line;
    input [`RK_MASK_W-1:0] mask;
    begin
      header = {`RK_SLOT_W{1'b0}};
      header[`RK_HDR_OPCODE] = opcode;
      header[`RK_HDR_MASK] = mask;
      header[`RK_HDR_TAG] = {{(`RK_TAG_W - TAG_W) {1'b0}}, tag};
      header[`RK_HDR_LINE] = line;
    end
  endfunction

  wire                           link_open = link_up && !link_down;

  // MemRead and MemClaim
  reg                            req_valid_reg;
  reg     [      `RK_SLOT_W-1:0] req_header_reg;

  // The picked request is selected by its one-hot grant, which is ready
  // before the encoded tag and needs no decode of it
  reg     [`RK_PROXY_KIND_W-1:0] req_kind;
  reg     [ `RK_LINE_ADDR_W-1:0] req_line;
  reg     [      `RK_MASK_W-1:0] req_mask;
  integer                        candidate;

  always @(*) begin
    req_kind = {`RK_PROXY_KIND_W{1'b0}};
    req_line = {`RK_LINE_ADDR_W{1'b0}};
    req_mask = {`RK_MASK_W{1'b0}};
    for (candidate = 0; candidate < TAGS; candidate = candidate + 1) begin
      if (req_pick_grant[candidate]) begin
        req_kind = req_kind | tag_kind[candidate*`RK_PROXY_KIND_W+:`RK_PROXY_KIND_W];
        req_line = req_line | tag_line[candidate*`RK_LINE_ADDR_W+:`RK_LINE_ADDR_W];
        req_mask = req_mask | tag_mask[candidate*`RK_MASK_W+:`RK_MASK_W];
      end
    end
  end

  wire [`RK_OPCODE_W-1:0] req_opcode = (req_kind == `RK_PROXY_CLAIM) ? `RK_OP_MEM_CLAIM :
      `RK_OP_MEM_READ;

  // The pickers look at link_up only. A pick in the link_down cycle is
  // dropped with the rest of the sender, and the tag table leaves its request
  // unsent, which keeps link_down off the picks' long paths.
  assign req_pick_enable = link_up && (!req_valid_reg || m_req_ready);

  // Offered and not taken
  reg  req_held_reg;
  wire req_held_next = m_req_valid && !m_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_held_reg <= 1'b0;
    end else begin
      req_held_reg <= req_held_next;
    end
  end

  // At link_down only a header that waits on the packer is kept
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (link_down) begin
      req_valid_reg <= req_held_next;
    end else if (req_pick_enable) begin
      req_valid_reg <= req_pick_valid;
    end else if (m_req_valid && m_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  // The header is loaded without the link state, which only gates the valid
  always @(posedge clk) begin
    if ((!req_valid_reg || m_req_ready) && req_pick_valid) begin
      req_header_reg <= header(req_opcode, req_pick_tag, req_line, req_mask);
    end
  end

  assign m_req_valid  = req_valid_reg && (link_open || req_held_reg);
  assign m_req_header = req_header_reg;

  // Write data RAMs
  wire [`RK_FAB_DATA_W-1:0] low_half;
  wire [`RK_FAB_DATA_W-1:0] high_half;
  wire                      read_line;

  // Pick stage
  //
  // The picked tag is registered before it addresses the RAMs, with a copy
  // for each RAM, because the round-robin pick over 128 tags leaves no time
  // for the address fan-out to all of their tiles in the same cycle.
  reg                       pick_valid_reg;
  reg  [         TAG_W-1:0] pick_tag_reg;
  reg  [         TAG_W-1:0] low_address_reg;
  reg  [         TAG_W-1:0] high_address_reg;
  reg                       read_valid_reg;
  reg  [         TAG_W-1:0] read_tag_reg;
  wire                      out_load;

  assign read_line = pick_valid_reg && (!read_valid_reg || out_load);
  assign wrt_pick_enable = link_up && (!pick_valid_reg || read_line);

  always @(posedge clk) begin
    if (!rst_n || link_down) begin
      pick_valid_reg <= 1'b0;
    end else if (wrt_pick_enable) begin
      pick_valid_reg <= wrt_pick_valid;
    end else if (read_line) begin
      pick_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wrt_pick_enable && wrt_pick_valid) begin
      pick_tag_reg     <= wrt_pick_tag;
      low_address_reg  <= wrt_pick_tag;
      high_address_reg <= wrt_pick_tag;
    end
  end

  rk_ram_1r1w #(
      .WIDTH(`RK_FAB_DATA_W),
      .DEPTH(TAGS)
  ) u_low_ram (
      .clk    (clk),
      .wr_en  (data_write_valid && !data_write_half),
      .wr_addr(data_write_tag),
      .wr_data(data_write_data),
      .rd_en  (read_line),
      .rd_addr(low_address_reg),
      .rd_data(low_half)
  );

  rk_ram_1r1w #(
      .WIDTH(`RK_FAB_DATA_W),
      .DEPTH(TAGS)
  ) u_high_ram (
      .clk    (clk),
      .wr_en  (data_write_valid && data_write_half),
      .wr_addr(data_write_tag),
      .wr_data(data_write_data),
      .rd_en  (read_line),
      .rd_addr(high_address_reg),
      .rd_data(high_half)
  );

  // Read stage
  always @(posedge clk) begin
    if (!rst_n || link_down) begin
      read_valid_reg <= 1'b0;
    end else if (read_line) begin
      read_valid_reg <= 1'b1;
    end else if (out_load) begin
      read_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_line) begin
      read_tag_reg <= pick_tag_reg;
    end
  end

  // Sector packing
  wire [`RK_MASK_W-1:0] read_mask = tag_mask[read_tag_reg*`RK_MASK_W+:`RK_MASK_W];
  wire [`RK_LINE_W-1:0] read_sectors = {high_half, low_half};
  reg [`RK_LINE_W-1:0] packed_sectors;
  reg [`RK_SECTOR_IDX_W:0] sector_count;
  integer sector;

  always @(*) begin
    packed_sectors = {`RK_LINE_W{1'b0}};
    sector_count   = {(`RK_SECTOR_IDX_W + 1) {1'b0}};
    for (sector = 0; sector < `RK_SECTORS; sector = sector + 1) begin
      if (read_mask[sector]) begin
        packed_sectors[sector_count[`RK_SECTOR_IDX_W-1:0]*`RK_SECTOR_W+:`RK_SECTOR_W] =
            read_sectors[sector*`RK_SECTOR_W+:`RK_SECTOR_W];
        sector_count = sector_count + 1'b1;
      end
    end
  end

  // Output beats
  reg                         out_valid_reg;
  reg                         out_second_reg;
  reg                         out_held_reg;
  reg                         out_two_beats_reg;
  reg  [      `RK_SLOT_W-1:0] out_header_reg;
  reg  [      `RK_LINE_W-1:0] out_sectors_reg;
  reg  [`RK_SLOT_COUNT_W-1:0] out_first_count_reg;
  reg  [`RK_SLOT_COUNT_W-1:0] out_second_count_reg;
  wire                        out_last = !out_two_beats_reg || out_second_reg;
  wire                        out_offer;
  wire                        out_take = out_offer && m_wrt_ready;
  wire                        out_done = out_take && out_last;

  // A beat that waits on the packer stays offered across link_down, and a
  // MemWrite whose first beat was taken still offers its second, which the
  // packer takes and drops while the link is down. The packer drops beats up
  // to the end of a packet caught mid-way, so a withdrawn second beat would
  // cost it the first packet after bring-up.
  wire                        out_keep = out_held_reg || out_second_reg;

  assign out_offer = out_valid_reg && (link_open || out_keep);
  assign out_load  = read_valid_reg && (!out_valid_reg || out_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_held_reg <= 1'b0;
    end else begin
      out_held_reg <= out_offer && !m_wrt_ready;
    end
  end

  // A kept beat that ends its MemWrite in the link_down cycle leaves the
  // register empty, since the read stage's beat behind it is dropped too
  always @(posedge clk) begin
    if (!rst_n || (link_down && (!out_keep || out_done))) begin
      out_valid_reg  <= 1'b0;
      out_second_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg  <= 1'b1;
      out_second_reg <= 1'b0;
    end else if (out_done) begin
      out_valid_reg  <= 1'b0;
      out_second_reg <= 1'b0;
    end else if (out_take) begin
      out_second_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_header_reg <= header(
          `RK_OP_MEM_WRITE,
          read_tag_reg,
          tag_line[read_tag_reg*`RK_LINE_ADDR_W+:`RK_LINE_ADDR_W],
          read_mask
      );
      out_sectors_reg <= packed_sectors;
      out_two_beats_reg <= (sector_count > HALF_COUNT);
      if (sector_count > HALF_COUNT) begin
        out_first_count_reg  <= HALF_SECTORS;
        out_second_count_reg <= sector_count[`RK_SLOT_COUNT_W-1:0] - HALF_SECTORS;
      end else begin
        out_first_count_reg  <= sector_count[`RK_SLOT_COUNT_W-1:0];
        out_second_count_reg <= {`RK_SLOT_COUNT_W{1'b0}};
      end
    end
  end


  assign m_wrt_valid = out_offer;
  assign m_wrt_header = out_header_reg;
  assign m_wrt_data = out_second_reg ? out_sectors_reg[`RK_LINE_W-1:`RK_PAYLOAD_W] :
      out_sectors_reg[`RK_PAYLOAD_W-1:0];
  assign m_wrt_count = out_second_reg ? out_second_count_reg : out_first_count_reg;
  assign m_wrt_last = out_last;

endmodule
