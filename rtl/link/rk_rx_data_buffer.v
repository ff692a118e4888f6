// Receive buffer of a data channel (WRT, DAT)
//
// Slots arrive as they sit in the flits, a packet's header slot followed by
// its data slots. The beat former takes the header, then the data slots four
// at a time, and offers each beat from an output register with the header
// repeated on every beat. Freed entries, header slot included, are reported at
// most four per cycle, and any excess is carried to later cycles.
`include "rk_defs.vh"

module rk_rx_data_buffer #(
    parameter DEPTH = 256
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire [`RK_SLOT_COUNT_W-1:0] in_count,
    input  wire [   `RK_PAYLOAD_W-1:0] in_slots,
    output wire                        m_valid,
    input  wire                        m_ready,
    output wire [      `RK_SLOT_W-1:0] m_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_count,
    output wire                        m_last,
    output wire [`RK_SLOT_COUNT_W-1:0] release_count
);

  localparam STAGE_DEPTH = 16;
  localparam WINDOW = 5;
  localparam STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam COUNT_W = $clog2(DEPTH + 1);

  wire [    STAGE_COUNT_W-1:0] stage_count;
  wire [WINDOW*`RK_SLOT_W-1:0] window;
  wire [                  3:0] sector_count;
  wire [                  3:0] data_slots;

  // Beat former state
  reg                          in_packet_reg;
  reg  [                  3:0] remaining_reg;
  reg  [       `RK_SLOT_W-1:0] header_reg;

  // Output beat
  reg                          valid_reg;
  reg  [       `RK_SLOT_W-1:0] beat_header_reg;
  reg  [    `RK_PAYLOAD_W-1:0] beat_data_reg;
  reg  [ `RK_SLOT_COUNT_W-1:0] beat_count_reg;
  reg                          beat_last_reg;
  reg                          beat_first_reg;

  // Release carry
  reg  [          COUNT_W-1:0] release_pending_reg;

  reg  [ `RK_SLOT_COUNT_W-1:0] beat_slots;
  reg  [ `RK_SLOT_COUNT_W-1:0] needed;
  reg  [                  3:0] remaining_after;
  reg  [       `RK_SLOT_W-1:0] beat_header;
  reg  [    `RK_PAYLOAD_W-1:0] beat_data;
  reg  [ `RK_SLOT_COUNT_W-1:0] pop_count;
  reg                          form;
  reg  [          COUNT_W-1:0] release_total;
  reg  [ `RK_SLOT_COUNT_W-1:0] release_now;
  wire                         load;
  wire                         taken;

  rk_rx_slot_queue #(
      .DEPTH      (DEPTH),
      .STAGE_DEPTH(STAGE_DEPTH),
      .WINDOW     (WINDOW)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_count   (in_count),
      .in_slots   (in_slots),
      .stage_count(stage_count),
      .window     (window),
      .pop_count  (pop_count)
  );

  // Data slots of the packet whose header heads the window
  rk_popcount8 u_sector_count (
      .in   (window[`RK_HDR_MASK]),
      .count(sector_count)
  );

  assign data_slots = sector_count + {3'd0, window[`RK_HDR_PARTIAL]};
  assign load = !valid_reg || m_ready;
  assign taken = valid_reg && m_ready;

  // Next beat
  integer slot;
  always @(*) begin
    beat_data = {`RK_PAYLOAD_W{1'b0}};
    if (!in_packet_reg) begin
      beat_slots      = (data_slots >= 4'd4) ? 3'd4 : data_slots[2:0];
      needed          = beat_slots + 3'd1;
      remaining_after = data_slots - {1'b0, beat_slots};
      beat_header     = window[0+:`RK_SLOT_W];
      for (slot = 0; slot < `RK_SLOTS; slot = slot + 1) begin
        if (slot < beat_slots) begin
          beat_data[slot*`RK_SLOT_W+:`RK_SLOT_W] = window[(slot+1)*`RK_SLOT_W+:`RK_SLOT_W];
        end
      end
    end else begin
      beat_slots      = (remaining_reg >= 4'd4) ? 3'd4 : remaining_reg[2:0];
      needed          = beat_slots;
      remaining_after = remaining_reg - {1'b0, beat_slots};
      beat_header     = header_reg;
      for (slot = 0; slot < `RK_SLOTS; slot = slot + 1) begin
        if (slot < beat_slots) begin
          beat_data[slot*`RK_SLOT_W+:`RK_SLOT_W] = window[slot*`RK_SLOT_W+:`RK_SLOT_W];
        end
      end
    end
    form = 1'b0;
    if (load && (stage_count != {STAGE_COUNT_W{1'b0}})) begin
      form = (needed != 3'd0) && (stage_count >= {{(STAGE_COUNT_W - 3) {1'b0}}, needed});
    end
    pop_count = form ? needed : 3'd0;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_packet_reg <= 1'b0;
      remaining_reg <= 4'd0;
      valid_reg     <= 1'b0;
    end else if (form) begin
      in_packet_reg <= (remaining_after != 4'd0);
      remaining_reg <= remaining_after;
      valid_reg     <= 1'b1;
    end else if (m_ready) begin
      valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (form) begin
      header_reg      <= beat_header;
      beat_header_reg <= beat_header;
      beat_data_reg   <= beat_data;
      beat_count_reg  <= beat_slots;
      beat_last_reg   <= (remaining_after == 4'd0);
      beat_first_reg  <= !in_packet_reg;
    end
  end

  assign m_valid  = valid_reg;
  assign m_header = beat_header_reg;
  assign m_data   = beat_data_reg;
  assign m_count  = beat_count_reg;
  assign m_last   = beat_last_reg;

  // Freed entries, at most four a cycle
  always @(*) begin
    release_total = release_pending_reg;
    if (taken) begin
      release_total = release_pending_reg + {{(COUNT_W - 3) {1'b0}}, beat_count_reg} +
          {{(COUNT_W - 1) {1'b0}}, beat_first_reg};
    end
    release_now = (release_total >= 4) ? 3'd4 : release_total[2:0];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      release_pending_reg <= {COUNT_W{1'b0}};
    end else begin
      release_pending_reg <= release_total - {{(COUNT_W - 3) {1'b0}}, release_now};
    end
  end

  assign release_count = release_now;

endmodule
