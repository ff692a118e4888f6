// Write data buffer of the coalescer
//
// W beats are merged into a line image with its byte enables, one beat per
// cycle, using the burst fields the intake queued at AW. A finished line waits
// in a two-entry queue until the write's MSHR comes out of the coalescer
// pipeline, then leaves as one WriteSectors of the touched sectors. Rejected
// writes are taken and dropped here, and never get an MSHR. While the link is
// down nothing is sent, and held lines wait for it to come up.
`include "rk_defs.vh"

module rk_write_buffer #(
    parameter MSHRS = `RK_MSHRS
) (
    input wire clk,
    input wire rst_n,
    input wire intake_enable,
    input wire send_enable,

    // Burst fields queued at AW
    input  wire                         s_desc_valid,
    output wire                         s_desc_ready,
    input  wire [`RK_LINE_OFFSET_W-1:0] s_desc_offset,
    input  wire [    `RK_AXI_LEN_W-1:0] s_desc_len,
    input  wire [   `RK_AXI_SIZE_W-1:0] s_desc_size,
    input  wire [  `RK_AXI_BURST_W-1:0] s_desc_burst,

    // AXI W
    input  wire [`RK_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`RK_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                      s_axi_wlast,
    input  wire                      s_axi_wvalid,
    output wire                      s_axi_wready,

    // Write MSHRs in AW order
    input wire                     order_valid,
    input wire [$clog2(MSHRS)-1:0] order_index,

    // WriteSectors out
    output wire [   $clog2(MSHRS)-1:0] send_index,
    input  wire [ `RK_LINE_ADDR_W-1:0] send_line,
    output wire                        send_valid,
    output wire                        m_wrt_valid,
    input  wire                        m_wrt_ready,
    output wire [      `RK_SLOT_W-1:0] m_wrt_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_wrt_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_wrt_count,
    output wire                        m_wrt_last,
    output wire                        reject_done,
    output wire                        busy
);

  localparam LINE_W = `RK_LINE_W;
  localparam LINE_BYTES = `RK_LINE_BYTES;
  localparam HALF_W = `RK_AXI_DATA_W;
  localparam HALF_BYTES = `RK_AXI_STRB_W;
  localparam SECTORS = `RK_SECTORS;
  localparam SECTOR_W = `RK_SECTOR_W;
  localparam SECTOR_BYTES = `RK_SECTOR_BYTES;
  localparam SLOT_W = `RK_SLOT_W;
  localparam SLOTS = `RK_SLOTS;
  localparam OFFSET_W = `RK_LINE_OFFSET_W;
  localparam INDEX_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam DESC_W = OFFSET_W + `RK_AXI_LEN_W + `RK_AXI_SIZE_W + `RK_AXI_BURST_W;
  localparam IMAGE_W = LINE_W + LINE_BYTES;
  localparam DESC_DEPTH = 8;
  localparam IMAGE_DEPTH = 2;
  localparam ORDER_DEPTH = MSHRS;
  localparam PACKET_SLOT_W = 4;
  localparam BEAT_W = 2;

  // Burst descriptor queue
  wire [ $clog2(DESC_DEPTH+1)-1:0] desc_count;
  wire [$clog2(IMAGE_DEPTH+1)-1:0] image_count;
  wire [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  wire                             desc_m_valid;
  wire                             desc_m_ready;
  wire [               DESC_W-1:0] desc_m_data;
  wire [             OFFSET_W-1:0] head_offset;
  wire [        `RK_AXI_LEN_W-1:0] head_len;
  wire [       `RK_AXI_SIZE_W-1:0] head_size;
  wire [      `RK_AXI_BURST_W-1:0] head_burst;
  wire                             head_reject;
  wire [               MASK_W-1:0] head_sectors;
  wire [             OFFSET_W-1:0] head_wrap_mask;

  rk_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_desc_valid),
      .s_ready(s_desc_ready),
      .s_data ({s_desc_offset, s_desc_len, s_desc_size, s_desc_burst}),
      .m_valid(desc_m_valid),
      .m_ready(desc_m_ready),
      .m_data (desc_m_data),
      .count  (desc_count)
  );

  assign {head_offset, head_len, head_size, head_burst} = desc_m_data;

  rk_axi_burst_decode u_decode (
      .offset   (head_offset),
      .len      (head_len),
      .size     (head_size),
      .burst    (head_burst),
      .reject   (head_reject),
      .sectors  (head_sectors),
      .wrap_mask(head_wrap_mask)
  );

  // Line assembly
  reg                      first_beat_reg;
  reg     [  OFFSET_W-1:0] beat_offset_reg;
  reg     [    LINE_W-1:0] image_data_reg;
  reg     [LINE_BYTES-1:0] image_strobe_reg;
  reg     [    LINE_W-1:0] merged_data;
  reg     [LINE_BYTES-1:0] merged_strobe;
  wire    [  OFFSET_W-1:0] beat_offset;
  wire    [  OFFSET_W-1:0] size_bytes;
  wire    [  OFFSET_W-1:0] size_mask;
  wire    [  OFFSET_W-1:0] incr_next;
  wire    [  OFFSET_W-1:0] wrap_next;
  wire    [  OFFSET_W-1:0] next_offset;
  wire                     beat_half;
  wire    [    LINE_W-1:0] base_data;
  wire    [LINE_BYTES-1:0] base_strobe;
  wire                     image_s_ready;
  wire                     image_push;
  wire                     w_take;

  integer                  byte_index;

  assign s_axi_wready = intake_enable && desc_m_valid && image_s_ready;
  assign w_take = s_axi_wvalid && s_axi_wready;
  assign desc_m_ready = w_take && s_axi_wlast;
  assign image_push = w_take && s_axi_wlast && !head_reject;
  assign reject_done = w_take && s_axi_wlast && head_reject;

  assign beat_offset = first_beat_reg ? head_offset : beat_offset_reg;
  assign size_bytes = {{(OFFSET_W - 1) {1'b0}}, 1'b1} << head_size;
  assign size_mask = size_bytes - 1'b1;
  assign incr_next = (beat_offset & ~size_mask) + size_bytes;
  assign wrap_next = (beat_offset & ~head_wrap_mask) | ((beat_offset + size_bytes) & head_wrap_mask);
  assign next_offset = (head_burst == `RK_AXI_BURST_WRAP) ? wrap_next : incr_next;
  assign beat_half = beat_offset[OFFSET_W-1];

  assign base_data = first_beat_reg ? {LINE_W{1'b0}} : image_data_reg;
  assign base_strobe = first_beat_reg ? {LINE_BYTES{1'b0}} : image_strobe_reg;

  // Byte lanes of a beat follow the address, so a beat fills one half line
  always @(*) begin
    merged_data   = base_data;
    merged_strobe = base_strobe;
    for (byte_index = 0; byte_index < HALF_BYTES; byte_index = byte_index + 1) begin
      if (s_axi_wstrb[byte_index]) begin
        if (beat_half) begin
          merged_data[HALF_W+8*byte_index+:8]  = s_axi_wdata[8*byte_index+:8];
          merged_strobe[HALF_BYTES+byte_index] = 1'b1;
        end else begin
          merged_data[8*byte_index+:8] = s_axi_wdata[8*byte_index+:8];
          merged_strobe[byte_index] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_beat_reg  <= 1'b1;
      beat_offset_reg <= {OFFSET_W{1'b0}};
    end else if (w_take) begin
      first_beat_reg  <= s_axi_wlast;
      beat_offset_reg <= next_offset;
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      image_data_reg   <= merged_data;
      image_strobe_reg <= merged_strobe;
    end
  end

  // Finished lines
  wire                  image_m_valid;
  wire                  image_m_ready;
  wire [   IMAGE_W-1:0] image_m_data;
  wire [    LINE_W-1:0] head_data;
  wire [LINE_BYTES-1:0] head_strobe;

  rk_fifo #(
      .WIDTH(IMAGE_W),
      .DEPTH(IMAGE_DEPTH)
  ) u_image_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(image_push),
      .s_ready(image_s_ready),
      .s_data ({merged_strobe, merged_data}),
      .m_valid(image_m_valid),
      .m_ready(image_m_ready),
      .m_data (image_m_data),
      .count  (image_count)
  );

  assign {head_strobe, head_data} = image_m_data;

  // Write MSHRs in AW order
  wire               order_m_valid;
  wire               order_m_ready;
  wire [INDEX_W-1:0] order_m_data;
  wire               order_s_ready;

  rk_fifo_ram #(
      .WIDTH(INDEX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(order_valid),
      .s_ready(order_s_ready),
      .s_data (order_index),
      .m_valid(order_m_valid),
      .m_ready(order_m_ready),
      .m_data (order_m_data),
      .count  (order_count)
  );

  // Packet layout: byte-enable slot when partial, then touched sectors
  reg     [       MASK_W-1:0] touched;
  reg     [       MASK_W-1:0] full;
  reg     [PACKET_SLOT_W-1:0] position      [0:SECTORS-1];
  wire                        partial;
  wire    [PACKET_SLOT_W-1:0] slot_total;
  wire    [              3:0] touched_count;

  integer                     sector;

  always @(*) begin
    for (sector = 0; sector < SECTORS; sector = sector + 1) begin
      touched[sector] = |head_strobe[SECTOR_BYTES*sector+:SECTOR_BYTES];
      full[sector]    = &head_strobe[SECTOR_BYTES*sector+:SECTOR_BYTES];
    end
  end

  assign partial = ((touched & ~full) != {MASK_W{1'b0}}) || (touched == {MASK_W{1'b0}});

  rk_popcount8 u_touched_count (
      .in   (touched),
      .count(touched_count)
  );

  assign slot_total = touched_count + {{(PACKET_SLOT_W - 1) {1'b0}}, partial};

  always @(*) begin
    position[0] = {{(PACKET_SLOT_W - 1) {1'b0}}, partial};
    for (sector = 1; sector < SECTORS; sector = sector + 1) begin
      position[sector] = position[sector-1] + {{(PACKET_SLOT_W - 1) {1'b0}}, touched[sector-1]};
    end
  end

  // Beat builder
  reg                            sending_reg;
  reg     [          BEAT_W-1:0] beat_reg;
  reg                            wrt_valid_reg;
  reg     [          SLOT_W-1:0] wrt_header_reg;
  reg     [   `RK_PAYLOAD_W-1:0] wrt_data_reg;
  reg     [`RK_SLOT_COUNT_W-1:0] wrt_count_reg;
  reg                            wrt_last_reg;
  reg     [   `RK_PAYLOAD_W-1:0] beat_data;
  wire    [   PACKET_SLOT_W-1:0] beat_base;
  wire    [   PACKET_SLOT_W-1:0] remaining;
  wire                           beat_last;
  wire    [`RK_SLOT_COUNT_W-1:0] beat_count;
  wire                           out_free;
  wire                           start;
  wire                           load;
  reg     [          SLOT_W-1:0] header;

  integer                        slot;
  reg     [   PACKET_SLOT_W-1:0] slot_position;

  assign beat_base  = {beat_reg, 2'b00};
  assign remaining  = slot_total - beat_base;
  assign beat_last  = (remaining <= SLOTS);
  assign beat_count = beat_last ? remaining[`RK_SLOT_COUNT_W-1:0] : SLOTS;

  always @(*) begin
    beat_data = {`RK_PAYLOAD_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_position = beat_base + slot[PACKET_SLOT_W-1:0];
      if (partial && (slot_position == {PACKET_SLOT_W{1'b0}})) begin
        beat_data[SLOT_W*slot+:SLOT_W] = head_strobe;
      end
      for (sector = 0; sector < SECTORS; sector = sector + 1) begin
        if (touched[sector] && (position[sector] == slot_position)) begin
          beat_data[SLOT_W*slot+:SLOT_W] = beat_data[SLOT_W*slot+:SLOT_W] |
              head_data[SECTOR_W*sector+:SECTOR_W];
        end
      end
    end
  end

  // WriteSectors header
  always @(*) begin
    header                  = {SLOT_W{1'b0}};
    header[`RK_HDR_OPCODE]  = `RK_OP_WRITE_SECTORS;
    header[`RK_HDR_ERR]     = `RK_ERR_OK;
    header[`RK_HDR_MASK]    = touched;
    header[`RK_HDR_TAG]     = {{(`RK_TAG_W - INDEX_W) {1'b0}}, order_m_data};
    header[`RK_HDR_LINE]    = send_line;
    header[`RK_HDR_PARTIAL] = partial;
  end

  assign out_free = !wrt_valid_reg || m_wrt_ready;
  assign start = !sending_reg && send_enable && image_m_valid && order_m_valid;
  assign load = out_free && (sending_reg || start);
  assign image_m_ready = load && beat_last;
  assign order_m_ready = load && beat_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg   <= 1'b0;
      beat_reg      <= {BEAT_W{1'b0}};
      wrt_valid_reg <= 1'b0;
    end else begin
      if (load) begin
        sending_reg <= !beat_last;
        beat_reg    <= beat_last ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
      end
      if (load) begin
        wrt_valid_reg <= 1'b1;
      end else if (m_wrt_ready) begin
        wrt_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      wrt_header_reg <= header;
      wrt_data_reg   <= beat_data;
      wrt_count_reg  <= beat_count;
      wrt_last_reg   <= beat_last;
    end
  end

  assign send_index   = order_m_data;
  assign send_valid   = load && !sending_reg;
  assign m_wrt_valid  = wrt_valid_reg;
  assign m_wrt_header = wrt_header_reg;
  assign m_wrt_data   = wrt_data_reg;
  assign m_wrt_count  = wrt_count_reg;
  assign m_wrt_last   = wrt_last_reg;
  assign busy         = sending_reg || wrt_valid_reg;

  wire unused_ok = &{1'b0, head_sectors, order_s_ready, desc_count, image_count, order_count};

endmodule
