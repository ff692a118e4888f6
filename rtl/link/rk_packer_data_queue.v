// Packer input queue for one data channel
//
// Beats enter at one per cycle. The packer sees the first three pending beats
// (count and, for a packet's first beat, the packet length in slots),
// pops up to three per cycle, and reads the beats in the next cycle. The
// incoming beat is visible in the cycle it arrives. While the link is down,
// and afterwards until the end of a packet caught mid-way, beats are dropped.
`include "rk_defs.vh"

module rk_packer_data_queue #(
    parameter DEPTH = 4
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    running,
    input  wire                                    flush,
    input  wire                                    s_valid,
    output wire                                    s_ready,
    input  wire [                  `RK_SLOT_W-1:0] s_header,
    input  wire [               `RK_PAYLOAD_W-1:0] s_data,
    input  wire [            `RK_SLOT_COUNT_W-1:0] s_count,
    input  wire                                    s_last,
    output wire [                             1:0] pending,
    output wire [          3*`RK_SLOT_COUNT_W-1:0] beat_count,
    output wire [                            11:0] beat_length,
    input  wire                                    advance,
    input  wire [                             1:0] pop_count,
    output wire [3*(`RK_SLOT_W+`RK_PAYLOAD_W)-1:0] issue_beats
);

  localparam VISIBLE = 3;
  localparam POINTER_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];
  localparam BEAT_W = `RK_SLOT_W + `RK_PAYLOAD_W;
  localparam CONTROL_W = `RK_SLOT_COUNT_W + 4;

  reg  [   BEAT_W-1:0] storage             [0:DEPTH-1];
  reg  [CONTROL_W-1:0] control             [0:DEPTH-1];
  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] select_pointer_reg;
  reg  [POINTER_W-1:0] issue_pointer_reg;
  reg  [  COUNT_W-1:0] pending_count_reg;
  reg  [  COUNT_W-1:0] held_count_reg;
  reg  [  COUNT_W-1:0] issued_count_reg;
  reg                  mid_packet_reg;
  reg                  dropping_reg;
  reg  [POINTER_W-1:0] write_pointer_next;
  reg  [POINTER_W-1:0] select_pointer_next;
  reg  [POINTER_W-1:0] issue_pointer_next;
  reg  [  COUNT_W-1:0] pending_count_next;
  reg  [  COUNT_W-1:0] held_count_next;
  reg  [  COUNT_W-1:0] issued_count_next;
  reg                  mid_packet_next;
  reg                  dropping_next;
  wire                 discard;
  wire                 transfer;
  wire                 push;
  wire [          3:0] sector_count;
  wire [          3:0] incoming_length;
  wire [CONTROL_W-1:0] incoming_control;
  wire [  COUNT_W-1:0] pending_with_push;
  wire [  COUNT_W-1:0] popped;
  wire [  COUNT_W-1:0] released;

  // Intake
  assign discard = flush || dropping_reg;
  assign s_ready = running && (discard || (held_count_reg != FULL_COUNT));
  assign transfer = s_valid && s_ready;
  assign push = transfer && !discard;

  rk_popcount8 u_sector_count (
      .in   (s_header[`RK_HDR_MASK]),
      .count(sector_count)
  );

  assign incoming_length = 4'd1 + {3'd0, s_header[`RK_HDR_PARTIAL]} + sector_count;
  assign incoming_control = {incoming_length, s_count};
  assign pending_with_push = pending_count_reg + {{(COUNT_W - 1) {1'b0}}, push};
  assign pending = (pending_with_push >= 3) ? 2'd3 : pending_with_push[1:0];

  // Pending beats, the incoming one right behind the stored ones
  genvar index;
  generate
    for (index = 0; index < VISIBLE; index = index + 1) begin : g_visible
      wire [POINTER_W-1:0] entry;
      wire [CONTROL_W-1:0] entry_control;
      assign entry = select_pointer_reg + index[POINTER_W-1:0];
      assign entry_control = (pending_count_reg > index) ? control[entry] : incoming_control;
      assign beat_count[index*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W] =
          entry_control[`RK_SLOT_COUNT_W-1:0];
      assign beat_length[index*4+:4] = entry_control[CONTROL_W-1:CONTROL_W-4];
    end
  endgenerate

  assign popped   = advance ? {{(COUNT_W - 2) {1'b0}}, pop_count} : {COUNT_W{1'b0}};
  assign released = advance ? issued_count_reg : {COUNT_W{1'b0}};

  // Pointers, counts and packet tracking
  always @(*) begin
    write_pointer_next  = write_pointer_reg + {{(POINTER_W - 1) {1'b0}}, push};
    select_pointer_next = select_pointer_reg + popped[POINTER_W-1:0];
    issue_pointer_next  = advance ? select_pointer_reg : issue_pointer_reg;
    pending_count_next  = pending_with_push - popped;
    held_count_next     = held_count_reg + {{(COUNT_W - 1) {1'b0}}, push} - released;
    issued_count_next   = advance ? popped : issued_count_reg;
    mid_packet_next     = transfer ? !s_last : mid_packet_reg;
    dropping_next       = discard && mid_packet_next;

    if (flush) begin
      write_pointer_next  = {POINTER_W{1'b0}};
      select_pointer_next = {POINTER_W{1'b0}};
      issue_pointer_next  = {POINTER_W{1'b0}};
      pending_count_next  = {COUNT_W{1'b0}};
      held_count_next     = {COUNT_W{1'b0}};
      issued_count_next   = {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg  <= {POINTER_W{1'b0}};
      select_pointer_reg <= {POINTER_W{1'b0}};
      issue_pointer_reg  <= {POINTER_W{1'b0}};
      pending_count_reg  <= {COUNT_W{1'b0}};
      held_count_reg     <= {COUNT_W{1'b0}};
      issued_count_reg   <= {COUNT_W{1'b0}};
      mid_packet_reg     <= 1'b0;
      dropping_reg       <= 1'b0;
    end else begin
      write_pointer_reg  <= write_pointer_next;
      select_pointer_reg <= select_pointer_next;
      issue_pointer_reg  <= issue_pointer_next;
      pending_count_reg  <= pending_count_next;
      held_count_reg     <= held_count_next;
      issued_count_reg   <= issued_count_next;
      mid_packet_reg     <= mid_packet_next;
      dropping_reg       <= dropping_next;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      storage[write_pointer_reg] <= {s_header, s_data};
      control[write_pointer_reg] <= incoming_control;
    end
  end

  // Beats selected in the previous cycle
  generate
    for (index = 0; index < VISIBLE; index = index + 1) begin : g_issue
      wire [POINTER_W-1:0] entry;
      assign entry = issue_pointer_reg + index[POINTER_W-1:0];
      assign issue_beats[index*BEAT_W+:BEAT_W] = storage[entry];
    end
  endgenerate

endmodule
