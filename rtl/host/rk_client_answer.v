// Client answers to the device: ReadData, ReadError and WriteDone
//
// Each queue entry is one copy of a line with up to four waiting requests.
// We send one packet per waiter, packing the sectors of its mask in order,
// and drop the packets of waiters from before the last link down.
`include "rk_defs.vh"

module rk_client_answer #(
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                          push_valid,
    input  wire [                   1:0] push_kind,
    input  wire [         `RK_ERR_W-1:0] push_err,
    input  wire [   `RK_LINE_ADDR_W-1:0] push_line,
    input  wire [        `RK_LINE_W-1:0] push_data,
    input  wire [       4*`RK_TAG_W-1:0] push_tags,
    input  wire [      4*`RK_MASK_W-1:0] push_masks,
    input  wire [4*`RK_LINK_EPOCH_W-1:0] push_epochs,
    input  wire [                   3:0] push_waiters,
    output wire [   $clog2(DEPTH+1)-1:0] count,
    output wire                          pop,

    input wire [`RK_LINK_EPOCH_W-1:0] epoch,

    output wire                     m_dat_valid,
    input  wire                     m_dat_ready,
    output wire [   `RK_SLOT_W-1:0] m_dat_header,
    output wire [`RK_PAYLOAD_W-1:0] m_dat_data,
    output wire [              2:0] m_dat_count,
    output wire                     m_dat_last,

    output wire                  m_rsp_valid,
    input  wire                  m_rsp_ready,
    output wire [`RK_SLOT_W-1:0] m_rsp_header
);

  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_READ_ERROR = 2'd1;
  localparam [1:0] KIND_WRITE_DONE = 2'd2;
  localparam ENTRY_W = 2 + `RK_ERR_W + `RK_LINE_ADDR_W + `RK_LINE_W + 4 * `RK_TAG_W +
      4 * `RK_MASK_W + 4 * `RK_LINK_EPOCH_W + 4;
  localparam SECTORS = `RK_SECTORS;
  localparam SECTOR_W = `RK_SECTOR_W;

  wire                          queue_ready_unused;
  wire                          head_valid;
  wire [           ENTRY_W-1:0] head;
  wire [                   1:0] head_kind;
  wire [         `RK_ERR_W-1:0] head_err;
  wire [   `RK_LINE_ADDR_W-1:0] head_line;
  wire [        `RK_LINE_W-1:0] head_data;
  wire [       4*`RK_TAG_W-1:0] head_tags;
  wire [      4*`RK_MASK_W-1:0] head_masks;
  wire [4*`RK_LINK_EPOCH_W-1:0] head_epochs;
  wire [                   3:0] head_waiters;

  // Two copies of the queue's pointers and read enable, each driving 13 of
  // the 26 register files that hold an entry
  rk_fifo_ram #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .COPIES(2)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(push_valid),
      .s_ready(queue_ready_unused),
      .s_data({
        push_kind, push_err, push_line, push_data, push_tags, push_masks, push_epochs, push_waiters
      }),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data(head),
      .count(count)
  );

  assign {head_kind, head_err, head_line, head_data, head_tags, head_masks, head_epochs,
          head_waiters} = head;

  // Waiter walk
  reg  [3:0] sent_reg;
  reg        beat_reg;
  reg        waiting_reg;
  reg  [3:0] hold_reg;
  wire [3:0] fresh;
  wire [3:0] live;
  wire [3:0] current;
  wire [1:0] current_index;
  wire       packet_done;
  wire       send_fire;

  genvar waiter;
  generate
    for (waiter = 0; waiter < 4; waiter = waiter + 1) begin : g_fresh
      assign fresh[waiter] = head_waiters[waiter] && (head_epochs[waiter*`RK_LINK_EPOCH_W+:`RK_LINK_EPOCH_W] == epoch);
    end
  endgenerate

  assign live = fresh & ~sent_reg;

  // A packet whose first beat has left is finished even if a link down made
  // it stale, so the link port never sees half a packet. A beat offered and
  // not yet taken stays offered the same way, because the RSP arbiter may
  // serve the proxy first in the link_down cycle.
  assign current = (beat_reg || waiting_reg) ? hold_reg : (live & (~live + 4'd1));
  assign current_index = {current[3] | current[2], current[3] | current[1]};

  wire [`RK_TAG_W-1:0] current_tag = head_tags[current_index*`RK_TAG_W+:`RK_TAG_W];
  wire [`RK_MASK_W-1:0] current_mask = head_masks[current_index*`RK_MASK_W+:`RK_MASK_W];

  // Sector packing
  reg [3:0] rank[0:SECTORS-1];
  reg [`RK_LINE_W-1:0] packed_sectors;
  wire [3:0] total;
  integer sector;
  integer slot;

  always @(*) begin
    rank[0] = 4'd0;
    for (sector = 1; sector < SECTORS; sector = sector + 1) begin
      rank[sector] = rank[sector-1] + {3'd0, current_mask[sector-1]};
    end
    packed_sectors = {`RK_LINE_W{1'b0}};
    for (slot = 0; slot < SECTORS; slot = slot + 1) begin
      for (sector = 0; sector < SECTORS; sector = sector + 1) begin
        if (current_mask[sector] && (rank[sector] == slot[3:0])) begin
          packed_sectors[slot*SECTOR_W+:SECTOR_W] = head_data[sector*SECTOR_W+:SECTOR_W];
        end
      end
    end
  end

  rk_popcount8 u_total (
      .in   (current_mask),
      .count(total)
  );

  wire two_beats = (total > 4'd4);
  wire [3:0] beat_count = beat_reg ? (total - 4'd4) : (two_beats ? 4'd4 : total);
  wire unused_count_top = beat_count[3];

  // Outputs
  wire is_data = (head_kind == KIND_DATA);
  wire offer = head_valid && (current != 4'd0);
  wire [`RK_OPCODE_W-1:0] opcode = (head_kind == KIND_WRITE_DONE) ? `RK_OP_WRITE_DONE :
      ((head_kind == KIND_READ_ERROR) ? `RK_OP_READ_ERROR : `RK_OP_READ_DATA);
  reg [`RK_SLOT_W-1:0] header;

  always @(*) begin
    header = {`RK_SLOT_W{1'b0}};
    header[`RK_HDR_OPCODE] = opcode;
    header[`RK_HDR_ERR] = (head_kind == KIND_DATA) ? `RK_ERR_OK : head_err;
    header[`RK_HDR_MASK] = current_mask;
    header[`RK_HDR_TAG] = current_tag;
    header[`RK_HDR_LINE] = head_line;
    header[`RK_HDR_PARTIAL] = 1'b0;
  end

  assign m_dat_valid = offer && is_data;
  assign m_dat_header = header;
  assign m_dat_data = beat_reg ? packed_sectors[`RK_LINE_W-1:`RK_PAYLOAD_W] :
      packed_sectors[`RK_PAYLOAD_W-1:0];
  assign m_dat_count = beat_count[2:0];
  assign m_dat_last = beat_reg || !two_beats;

  assign m_rsp_valid = offer && !is_data;
  assign m_rsp_header = header;

  assign send_fire = (m_dat_valid && m_dat_ready) || (m_rsp_valid && m_rsp_ready);
  assign packet_done = send_fire && (!is_data || m_dat_last);

  // An entry leaves after its last live packet, or at once when none is left
  assign pop = head_valid && ((current == 4'd0) || (packet_done && ((live & ~current) == 4'd0)));

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= 4'd0;
      beat_reg <= 1'b0;
    end else begin
      if (pop) begin
        sent_reg <= 4'd0;
        beat_reg <= 1'b0;
      end else if (packet_done) begin
        sent_reg <= sent_reg | current;
        beat_reg <= 1'b0;
      end else if (send_fire) begin
        beat_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= 1'b0;
    end else begin
      waiting_reg <= offer && !send_fire;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 4'd0;
    end else if ((send_fire && !packet_done) || (offer && !send_fire)) begin
      hold_reg <= current;
    end
  end

endmodule
