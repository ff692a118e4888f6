// WriteSectors intake: gathers a write's beats into one line-wide entry
`include "rk_defs.vh"

module rk_client_write_intake #(
    parameter DEPTH = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [3:0] epoch,

    input  wire                     s_wrt_valid,
    output wire                     s_wrt_ready,
    input  wire [   `RK_SLOT_W-1:0] s_wrt_header,
    input  wire [`RK_PAYLOAD_W-1:0] s_wrt_data,
    input  wire [              2:0] s_wrt_count,
    input  wire                     s_wrt_last,

    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [      `RK_TAG_W-1:0] m_tag,
    output wire [`RK_LINE_ADDR_W-1:0] m_line,
    output wire [     `RK_MASK_W-1:0] m_mask,
    output wire [     `RK_MASK_W-1:0] m_partial,
    output wire [ `RK_LINE_BYTES-1:0] m_enables,
    output wire [     `RK_LINE_W-1:0] m_data,
    output wire [                3:0] m_epoch
);

  localparam SECTORS = `RK_SECTORS;
  localparam SECTOR_W = `RK_SECTOR_W;
  localparam SECTOR_BYTES = `RK_SECTOR_BYTES;
  localparam ENTRY_W = `RK_TAG_W + `RK_LINE_ADDR_W + 2 * `RK_MASK_W + `RK_LINE_BYTES +
      `RK_LINE_W + 4;

  // Assembly
  reg                           complete_reg;
  reg     [                3:0] slot_base_reg;
  reg     [     `RK_LINE_W-1:0] data_reg;
  reg     [     `RK_LINE_W-1:0] data_next;
  reg     [ `RK_LINE_BYTES-1:0] enables_reg;
  reg     [ `RK_LINE_BYTES-1:0] enables_next;
  reg     [      `RK_TAG_W-1:0] tag_reg;
  reg     [`RK_LINE_ADDR_W-1:0] line_reg;
  reg     [     `RK_MASK_W-1:0] mask_reg;
  reg                           partial_reg;
  reg     [                3:0] epoch_reg;
  reg     [                3:0] rank          [0:SECTORS-1];
  reg     [                3:0] offset;
  wire                          beat_fire;
  wire                          queue_ready;
  wire    [     `RK_MASK_W-1:0] mask_in;
  wire                          partial_in;
  integer                       sector;

  assign s_wrt_ready = !complete_reg;
  assign beat_fire = s_wrt_valid && s_wrt_ready;
  assign mask_in = s_wrt_header[`RK_HDR_MASK];
  assign partial_in = s_wrt_header[`RK_HDR_PARTIAL];
  wire unused_header_fields = &{1'b0, s_wrt_header[`RK_SLOT_W-1:`RK_HDR_PARTIAL+1],
                                s_wrt_header[31:28], s_wrt_header[`RK_HDR_ERR],
                                s_wrt_header[`RK_HDR_OPCODE]};

  // Slot k of the packet holds the sector whose rank in the mask is k, after
  // the byte-enable slot when the write is partial.
  always @(*) begin
    data_next = data_reg;
    enables_next = enables_reg;
    for (sector = 0; sector < SECTORS; sector = sector + 1) begin
      if (sector == 0) begin
        rank[sector] = {3'd0, partial_in};
      end else begin
        rank[sector] = rank[sector-1] + {3'd0, mask_in[sector-1]};
      end
      offset = rank[sector] - slot_base_reg;
      if (mask_in[sector] && (rank[sector] >= slot_base_reg) && (offset < {1'b0, s_wrt_count})) begin
        data_next[sector*SECTOR_W+:SECTOR_W] = s_wrt_data[offset[1:0]*SECTOR_W+:SECTOR_W];
      end
      if (!partial_in && (slot_base_reg == 4'd0)) begin
        enables_next[sector*SECTOR_BYTES+:SECTOR_BYTES] = {SECTOR_BYTES{mask_in[sector]}};
      end
    end
    if (partial_in && (slot_base_reg == 4'd0)) begin
      enables_next = s_wrt_data[SECTOR_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_reg  <= 1'b0;
      slot_base_reg <= 4'd0;
    end else begin
      if (beat_fire) begin
        slot_base_reg <= s_wrt_last ? 4'd0 : slot_base_reg + 4'd4;
        complete_reg  <= s_wrt_last;
      end else if (complete_reg && queue_ready) begin
        complete_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      data_reg    <= data_next;
      enables_reg <= enables_next;
      tag_reg     <= s_wrt_header[`RK_HDR_TAG];
      line_reg    <= s_wrt_header[`RK_HDR_LINE];
      mask_reg    <= mask_in;
      partial_reg <= partial_in;
      epoch_reg   <= epoch;
    end
  end

  // Sectors the write covers only in part
  reg [`RK_MASK_W-1:0] partial_sectors;

  always @(*) begin
    for (sector = 0; sector < SECTORS; sector = sector + 1) begin
      partial_sectors[sector] = mask_reg[sector] && partial_reg &&
          (enables_reg[sector*SECTOR_BYTES+:SECTOR_BYTES] != {SECTOR_BYTES{1'b1}});
    end
  end

  // Write queue
  wire [$clog2(DEPTH+1)-1:0] queue_count_unused;
  wire [ENTRY_W-1:0] head;

  rk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(complete_reg),
      .s_ready(queue_ready),
      .s_data ({tag_reg, line_reg, mask_reg, partial_sectors, enables_reg, data_reg, epoch_reg}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (head),
      .count  (queue_count_unused)
  );

  assign {m_tag, m_line, m_mask, m_partial, m_enables, m_data, m_epoch} = head;

endmodule
