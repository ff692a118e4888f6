// WriteSectors intake
//
// Gathers a write's beats into one line-wide entry and queues the entries for
// the lookup pipeline, which may have several writes in flight. An entry is
// issued when the pipeline takes it and released when its write is done, and
// a write that must wait rewinds the issue pointer to itself, so that it and
// every younger write go through the pipeline again in order.
`include "rk_defs.vh"

module rk_client_write_intake #(
    parameter DEPTH = 8,
    parameter PTR_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire link_down,

    input wire [`RK_LINK_EPOCH_W-1:0] epoch,

    input  wire                     s_wrt_valid,
    output wire                     s_wrt_ready,
    input  wire [   `RK_SLOT_W-1:0] s_wrt_header,
    input  wire [`RK_PAYLOAD_W-1:0] s_wrt_data,
    input  wire [              2:0] s_wrt_count,
    input  wire                     s_wrt_last,

    // Entry at the issue pointer
    output wire                        m_valid,
    input  wire                        m_take,
    output wire [           PTR_W-1:0] m_pointer,
    output wire [       `RK_TAG_W-1:0] m_tag,
    output wire [ `RK_LINE_ADDR_W-1:0] m_line,
    output wire [      `RK_MASK_W-1:0] m_mask,
    output wire [      `RK_MASK_W-1:0] m_partial,
    output wire [`RK_LINK_EPOCH_W-1:0] m_epoch,

    // Issue again from a write that must wait, and release a finished write
    input wire             rewind_valid,
    input wire [PTR_W-1:0] rewind_pointer,
    input wire             release_valid,

    // Bytes of an issued write, one cycle after the read
    input  wire                      read_valid,
    input  wire [         PTR_W-1:0] read_pointer,
    output wire [`RK_LINE_BYTES-1:0] read_enables,
    output wire [    `RK_LINE_W-1:0] read_data
);

  localparam SECTORS = `RK_SECTORS;
  localparam SECTOR_W = `RK_SECTOR_W;
  localparam SECTOR_BYTES = `RK_SECTOR_BYTES;
  localparam INDEX_W = $clog2(DEPTH);
  localparam BYTES_W = `RK_LINE_BYTES + `RK_LINE_W;

  // Assembly
  reg                            complete_reg;
  reg     [                 3:0] slot_base_reg;
  reg     [      `RK_LINE_W-1:0] data_reg;
  reg     [      `RK_LINE_W-1:0] data_next;
  reg     [  `RK_LINE_BYTES-1:0] enables_reg;
  reg     [  `RK_LINE_BYTES-1:0] enables_next;
  reg     [       `RK_TAG_W-1:0] tag_reg;
  reg     [ `RK_LINE_ADDR_W-1:0] line_reg;
  reg     [      `RK_MASK_W-1:0] mask_reg;
  reg                            partial_reg;
  reg     [`RK_LINK_EPOCH_W-1:0] epoch_reg;
  reg     [                 3:0] rank          [0:SECTORS-1];
  reg     [                 3:0] offset;
  wire                           beat_fire;
  wire                           queue_ready;
  wire    [      `RK_MASK_W-1:0] mask_in;
  wire                           partial_in;
  integer                        sector;

  // A new write may start in the cycle the gathered one moves to the queue
  assign s_wrt_ready = !complete_reg || queue_ready;
  assign beat_fire = s_wrt_valid && s_wrt_ready;
  assign mask_in = s_wrt_header[`RK_HDR_MASK];
  assign partial_in = s_wrt_header[`RK_HDR_PARTIAL];
  // Only WriteSectors comes on this channel, and it has no status to read
  wire unused_header_fields = &{1'b0, s_wrt_header[`RK_HDR_ZERO_HIGH],
                                s_wrt_header[`RK_HDR_ZERO_LOW], s_wrt_header[`RK_HDR_ERR],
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

  // The link port drops the rest of a packet at link down, so a write that
  // is not whole by then is dropped too and the next beat starts a packet
  always @(posedge clk) begin
    if (!rst_n) begin
      complete_reg  <= 1'b0;
      slot_base_reg <= 4'd0;
    end else begin
      if (beat_fire) begin
        slot_base_reg <= (s_wrt_last || link_down) ? 4'd0 : slot_base_reg + 4'd4;
        complete_reg  <= s_wrt_last;
      end else begin
        if (link_down) begin
          slot_base_reg <= 4'd0;
        end
        if (queue_ready) begin
          complete_reg <= 1'b0;
        end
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

  // Entry queue: fields in flops, bytes in RAM
  reg  [           PTR_W-1:0] push_reg;
  reg  [           PTR_W-1:0] issue_reg;
  reg  [           PTR_W-1:0] release_reg;
  reg  [       `RK_TAG_W-1:0] entry_tag_reg                            [0:DEPTH-1];
  reg  [ `RK_LINE_ADDR_W-1:0] entry_line_reg                           [0:DEPTH-1];
  reg  [      `RK_MASK_W-1:0] entry_mask_reg                           [0:DEPTH-1];
  reg  [      `RK_MASK_W-1:0] entry_partial_reg                        [0:DEPTH-1];
  reg  [`RK_LINK_EPOCH_W-1:0] entry_epoch_reg                          [0:DEPTH-1];
  wire                        push = complete_reg && queue_ready;
  wire [         INDEX_W-1:0] push_index = push_reg[INDEX_W-1:0];
  wire [         INDEX_W-1:0] issue_index = issue_reg[INDEX_W-1:0];

  // The RAM is addressed without the pointer's wrap bit
  wire                        unused_read_wrap = read_pointer[PTR_W-1];

  // Room in the queue and the entry the next push writes are registers of
  // their own, so neither s_wrt_ready nor the entries' write enables wait
  // for a subtraction or a decode of the pointers
  reg                        queue_ready_reg;
  reg  [          DEPTH-1:0] push_select_reg;
  wire [          PTR_W-1:0] release_next = release_reg + {{(PTR_W - 1) {1'b0}}, release_valid};

  assign queue_ready = queue_ready_reg;

  // Whether an entry waits at the issue pointer has its own register, so the
  // pipeline's operation choice starts from a flop rather than from a compare
  // of the two pointers, whose bits fan out to every entry
  reg              head_valid_reg;
  wire [PTR_W-1:0] push_next = push ? push_reg + 1'b1 : push_reg;
  wire [PTR_W-1:0] issue_next = rewind_valid ? rewind_pointer :
      (m_take ? issue_reg + 1'b1 : issue_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      push_reg        <= {PTR_W{1'b0}};
      issue_reg       <= {PTR_W{1'b0}};
      release_reg     <= {PTR_W{1'b0}};
      head_valid_reg  <= 1'b0;
      queue_ready_reg <= 1'b1;
      push_select_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
    end else begin
      push_reg        <= push_next;
      issue_reg       <= issue_next;
      release_reg     <= release_next;
      head_valid_reg  <= (issue_next != push_next);
      queue_ready_reg <= ((push_next - release_next) < DEPTH[PTR_W-1:0]);
      if (push) begin
        push_select_reg <= {push_select_reg[DEPTH-2:0], push_select_reg[DEPTH-1]};
      end
    end
  end

  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (push && push_select_reg[entry]) begin
        entry_tag_reg[entry]     <= tag_reg;
        entry_line_reg[entry]    <= line_reg;
        entry_mask_reg[entry]    <= mask_reg;
        entry_partial_reg[entry] <= partial_sectors;
        entry_epoch_reg[entry]   <= epoch_reg;
      end
    end
  end

  assign m_valid   = head_valid_reg;
  assign m_pointer = issue_reg;
  assign m_tag     = entry_tag_reg[issue_index];
  assign m_line    = entry_line_reg[issue_index];
  assign m_mask    = entry_mask_reg[issue_index];
  assign m_partial = entry_partial_reg[issue_index];
  assign m_epoch   = entry_epoch_reg[issue_index];

  // An entry is written only while free and read only once issued, so the
  // two ports never meet on one address
  rk_ram_1r1w #(
      .WIDTH(BYTES_W),
      .DEPTH(DEPTH)
  ) u_bytes (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(push_index),
      .wr_data({enables_reg, data_reg}),
      .rd_en  (read_valid),
      .rd_addr(read_pointer[INDEX_W-1:0]),
      .rd_data({read_enables, read_data})
  );

endmodule
