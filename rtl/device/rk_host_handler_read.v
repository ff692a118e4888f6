// Read data of the host-request handler: GPU memory beats are kept per
// tracker and sent as MemReadData packets of two beats
`include "rk_defs.vh"

module rk_host_handler_read #(
    parameter TRACKERS = `RK_HOST_TRACKERS
) (
    input wire clk,
    input wire rst_n,

    // R beats
    input wire                          beat_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] beat_index,
    input wire                          beat_last,
    input wire [    `RK_AXI_DATA_W-1:0] beat_data,

    // Answer to send
    input  wire                          send_valid,
    output wire                          send_ready,
    input  wire [`RK_HOST_TRACKER_W-1:0] send_index,
    input  wire [        `RK_SLOT_W-1:0] send_header,

    // DAT channel
    output wire                        m_dat_valid,
    input  wire                        m_dat_ready,
    output wire [      `RK_SLOT_W-1:0] m_dat_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_dat_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_dat_count,
    output wire                        m_dat_last,

    // First and last beat taken
    output wire                          taken_valid,
    output wire                          done_valid,
    output wire [`RK_HOST_TRACKER_W-1:0] out_index
);

  localparam INDEX_W = `RK_HOST_TRACKER_W;
  localparam BEAT_W = `RK_AXI_DATA_W;
  localparam HEADER_W = `RK_SLOT_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_W = INDEX_W + HEADER_W + 1 + BEAT_W;
  localparam COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [COUNT_W-1:0] ROOM_LIMIT = OUT_DEPTH;
  localparam [`RK_SLOT_COUNT_W-1:0] FULL_BEAT = `RK_SLOTS;

  reg                 packet_valid_reg;
  reg                 packet_beat_reg;
  reg  [ INDEX_W-1:0] packet_index_reg;
  reg  [HEADER_W-1:0] packet_header_reg;
  reg                 pending_reg;
  reg  [ INDEX_W-1:0] pending_index_reg;
  reg  [HEADER_W-1:0] pending_header_reg;
  reg                 pending_last_reg;

  wire [  BEAT_W-1:0] stored_data;
  wire                out_valid;
  wire [   OUT_W-1:0] out_data;
  wire [ COUNT_W-1:0] out_count;

  // A beat is read only when the output queue has room for it and the one
  // already in flight
  wire                room = ({{(COUNT_W - 1) {1'b0}}, pending_reg} + out_count) < ROOM_LIMIT;
  wire                issue = packet_valid_reg && room;
  wire                packet_end = issue && packet_beat_reg;

  assign send_ready = !packet_valid_reg || packet_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_valid_reg <= 1'b0;
      packet_beat_reg  <= 1'b0;
      pending_reg      <= 1'b0;
    end else begin
      if (send_valid && send_ready) begin
        packet_valid_reg <= 1'b1;
        packet_beat_reg  <= 1'b0;
      end else if (packet_end) begin
        packet_valid_reg <= 1'b0;
      end else if (issue) begin
        packet_beat_reg <= 1'b1;
      end
      pending_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (send_valid && send_ready) begin
      packet_index_reg  <= send_index;
      packet_header_reg <= send_header;
    end
    if (issue) begin
      pending_index_reg  <= packet_index_reg;
      pending_header_reg <= packet_header_reg;
      pending_last_reg   <= packet_beat_reg;
    end
  end

  // Beats by tracker and beat number
  rk_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(2 * TRACKERS)
  ) u_beats (
      .clk    (clk),
      .wr_en  (beat_valid),
      .wr_addr({beat_index, beat_last}),
      .wr_data(beat_data),
      .rd_en  (issue),
      .rd_addr({packet_index_reg, packet_beat_reg}),
      .rd_data(stored_data)
  );

  rk_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pending_reg),
      .s_ready(),
      .s_data ({pending_index_reg, pending_header_reg, pending_last_reg, stored_data}),
      .m_valid(out_valid),
      .m_ready(m_dat_ready),
      .m_data (out_data),
      .count  (out_count)
  );

  assign m_dat_valid  = out_valid;
  assign m_dat_data   = out_data[BEAT_W-1:0];
  assign m_dat_last   = out_data[BEAT_W];
  assign m_dat_header = out_data[BEAT_W+1+:HEADER_W];
  assign m_dat_count  = FULL_BEAT;
  assign out_index    = out_data[OUT_W-1-:INDEX_W];
  assign taken_valid  = out_valid && m_dat_ready && !m_dat_last;
  assign done_valid   = out_valid && m_dat_ready && m_dat_last;

endmodule
