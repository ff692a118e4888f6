// Request intake of the host-request handler
//
// MemRead and MemClaim come from REQ as single headers. MemWrite beats from
// WRT are gathered slot by slot into a staging buffer, and a complete write
// waits in a second register, expanded to line order with its byte strobes,
// until it gets a tracker. One request a cycle goes on to allocation, taking
// REQ and WRT in turn when both are waiting.
`include "rk_defs.vh"

module rk_host_handler_intake (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire link_down,

    // Receive channels
    input  wire                        s_req_valid,
    output wire                        s_req_ready,
    input  wire [      `RK_SLOT_W-1:0] s_req_header,
    input  wire                        s_wrt_valid,
    output wire                        s_wrt_ready,
    input  wire [      `RK_SLOT_W-1:0] s_wrt_header,
    input  wire [   `RK_PAYLOAD_W-1:0] s_wrt_data,
    input  wire [`RK_SLOT_COUNT_W-1:0] s_wrt_count,
    input  wire                        s_wrt_last,

    // Allocation
    input  wire                       read_room,
    input  wire                       write_room,
    output wire                       new_valid,
    output wire                       new_write,
    output wire                       new_claim,
    output wire [`RK_LINE_ADDR_W-1:0] new_line,
    output wire [      `RK_TAG_W-1:0] new_tag,
    output wire [     `RK_LINE_W-1:0] new_data,
    output wire [ `RK_LINE_BYTES-1:0] new_strobe,

    // Packets with an opcode the handler does not serve
    output wire bad_req,
    output wire bad_wrt
);

  localparam SLOT_W = `RK_SLOT_W;
  localparam SLOT_COUNT_W = `RK_SLOT_COUNT_W;
  localparam PACKET_SLOTS = `RK_SECTORS + 1;
  localparam FILL_W = 4;
  localparam SECTORS = `RK_SECTORS;
  localparam SECTOR_BYTES = `RK_SECTOR_BYTES;

  // Opcode checks
  wire [`RK_OPCODE_W-1:0] req_opcode = s_req_header[`RK_HDR_OPCODE];
  wire [`RK_OPCODE_W-1:0] wrt_opcode = s_wrt_header[`RK_HDR_OPCODE];
  wire req_good = (req_opcode == `RK_OP_MEM_READ) || (req_opcode == `RK_OP_MEM_CLAIM);
  wire wrt_good = (wrt_opcode == `RK_OP_MEM_WRITE);

  // Staging and complete write
  reg [PACKET_SLOTS*SLOT_W-1:0] staging_reg;
  reg [PACKET_SLOTS*SLOT_W-1:0] staging_next;
  reg [FILL_W-1:0] fill_reg;
  reg [FILL_W-1:0] fill_next;
  reg complete_valid_reg;
  reg [`RK_MASK_W-1:0] complete_mask_reg;
  reg complete_partial_reg;
  reg [`RK_TAG_W-1:0] complete_tag_reg;
  reg [`RK_LINE_ADDR_W-1:0] complete_line_reg;
  reg [PACKET_SLOTS*SLOT_W-1:0] complete_slots_reg;
  reg prefer_write_reg;

  // Allocation choice. A complete write was taken before any REQ still
  // waiting, so it goes first, and turns are kept fair by holding back the
  // last beat of a write instead.
  wire req_candidate = link_up && s_req_valid && req_good && read_room;
  wire choose_write = link_up && complete_valid_reg && write_room;
  wire choose_req = req_candidate && !choose_write;
  wire complete_free = !complete_valid_reg || choose_write;
  wire hold_last = req_candidate && !prefer_write_reg;

  assign s_req_ready = link_up && (!req_good || choose_req);
  assign s_wrt_ready = link_up && (!s_wrt_last || !wrt_good || (complete_free && !hold_last));

  wire wrt_take = s_wrt_valid && s_wrt_ready;
  wire wrt_complete = wrt_take && s_wrt_last && wrt_good;

  assign bad_req = s_req_valid && s_req_ready && !req_good;
  assign bad_wrt = wrt_take && s_wrt_last && !wrt_good;

  // Beat slots into the staging buffer
  always @(*) begin : gather
    integer slot;
    integer beat_slot;
    staging_next = staging_reg;
    for (slot = 0; slot < PACKET_SLOTS; slot = slot + 1) begin
      for (beat_slot = 0; beat_slot < `RK_SLOTS; beat_slot = beat_slot + 1) begin
        if ((fill_reg + beat_slot[FILL_W-1:0] == slot[FILL_W-1:0]) &&
            (beat_slot[SLOT_COUNT_W-1:0] < s_wrt_count)) begin
          staging_next[slot*SLOT_W+:SLOT_W] = s_wrt_data[beat_slot*SLOT_W+:SLOT_W];
        end
      end
    end
    fill_next = fill_reg;
    if (wrt_take) begin
      fill_next = s_wrt_last ? {FILL_W{1'b0}} : fill_reg + {{(FILL_W - SLOT_COUNT_W) {1'b0}}, s_wrt_count};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || link_down) begin
      fill_reg <= {FILL_W{1'b0}};
      complete_valid_reg <= 1'b0;
    end else begin
      fill_reg <= fill_next;
      if (wrt_complete) begin
        complete_valid_reg <= 1'b1;
      end else if (choose_write) begin
        complete_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_write_reg <= 1'b0;
    end else if (choose_write || choose_req) begin
      prefer_write_reg <= choose_req;
    end
  end

  always @(posedge clk) begin
    if (wrt_take) begin
      staging_reg <= staging_next;
    end
    if (wrt_complete) begin
      complete_mask_reg <= s_wrt_header[`RK_HDR_MASK];
      complete_partial_reg <= s_wrt_header[`RK_HDR_PARTIAL];
      complete_tag_reg <= s_wrt_header[`RK_HDR_TAG];
      complete_line_reg <= s_wrt_header[`RK_HDR_LINE];
      complete_slots_reg <= staging_next;
    end
  end

  // Expansion to line order: sector s sits in slot PARTIAL plus the number
  // of mask bits below s
  wire [`RK_MASK_W-1:0] write_mask = complete_mask_reg;
  wire write_partial = complete_partial_reg;
  wire [SLOT_W-1:0] byte_enables = complete_slots_reg[SLOT_W-1:0];
  reg [`RK_LINE_W-1:0] line_data;
  reg [`RK_LINE_BYTES-1:0] line_strobe;

  always @(*) begin : expand
    integer sector;
    integer source;
    source = write_partial ? 1 : 0;
    for (sector = 0; sector < SECTORS; sector = sector + 1) begin
      line_data[sector*SLOT_W+:SLOT_W] = complete_slots_reg[source*SLOT_W+:SLOT_W];
      if (!write_mask[sector]) begin
        line_strobe[sector*SECTOR_BYTES+:SECTOR_BYTES] = {SECTOR_BYTES{1'b0}};
      end else if (write_partial) begin
        line_strobe[sector*SECTOR_BYTES+:SECTOR_BYTES] = byte_enables[sector*SECTOR_BYTES+:SECTOR_BYTES];
      end else begin
        line_strobe[sector*SECTOR_BYTES+:SECTOR_BYTES] = {SECTOR_BYTES{1'b1}};
      end
      if (write_mask[sector]) begin
        source = source + 1;
      end
    end
  end

  // New request
  assign new_valid  = choose_req || choose_write;
  assign new_write  = choose_write;
  assign new_claim  = !choose_write && (req_opcode == `RK_OP_MEM_CLAIM);
  assign new_line   = choose_write ? complete_line_reg : s_req_header[`RK_HDR_LINE];
  assign new_tag    = choose_write ? complete_tag_reg : s_req_header[`RK_HDR_TAG];
  assign new_data   = line_data;
  assign new_strobe = line_strobe;

endmodule
