// Write intake pointers and packet assembly, bound into rk_client_write_intake
`include "rk_defs.vh"

module rk_client_write_intake_checker #(
    parameter DEPTH = 8,
    parameter PTR_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PTR_W-1:0] push_pointer,
    input logic [PTR_W-1:0] issue_pointer,
    input logic [PTR_W-1:0] release_pointer,
    input logic             push,
    input logic             take,
    input logic             rewind_valid,
    input logic [PTR_W-1:0] rewind_pointer,
    input logic             release_valid,
    input logic                  read_valid,
    input logic [     PTR_W-1:0] read_pointer,
    input logic                  link_down,
    input logic                  beat_fire,
    input logic [`RK_SLOT_W-1:0] beat_header,
    input logic [           2:0] beat_count,
    input logic                  beat_last,
    input logic [           3:0] slot_base
);

  // Distances from the release pointer
  logic [PTR_W-1:0] held;
  logic [PTR_W-1:0] issued;
  logic [PTR_W-1:0] rewind_distance;
  logic [PTR_W-1:0] read_distance;

  assign held = push_pointer - release_pointer;
  assign issued = issue_pointer - release_pointer;
  assign rewind_distance = rewind_pointer - release_pointer;
  assign read_distance = read_pointer - release_pointer;

  entries_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= DEPTH)
  else $error("write intake holds %0d entries", held);

  issue_within_held :
  assert property (@(posedge clk) disable iff (!rst_n) issued <= held)
  else $error("write intake issued past the last entry written");

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(held) < DEPTH)
  else $error("write intake written while full");

  take_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> issue_pointer != push_pointer)
  else $error("write taken from an empty intake");

  // A released write was issued, and a write goes back only to an entry that
  // is issued and not yet released
  release_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> issued != 0)
  else $error("write released before it was issued");

  rewind_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_valid |-> rewind_distance < issued)
  else $error("write intake rewound to an entry not in flight");

  read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_distance < issued)
  else $error("write bytes read from an entry not in flight");

  // Packet assembly, tracked from the beats alone. A link down drops a
  // packet that has not had its last beat.
  logic                  in_packet;
  logic [`RK_SLOT_W-1:0] packet_header;
  logic [           3:0] slots_taken;
  logic [           3:0] packet_slots;

  assign packet_slots = 4'($countones(beat_header[`RK_HDR_MASK])) + 4'(beat_header[`RK_HDR_PARTIAL]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      slots_taken <= 4'd0;
    end else if (beat_fire) begin
      in_packet     <= !beat_last && !link_down;
      slots_taken   <= (beat_last || link_down) ? 4'd0 : (in_packet ? slots_taken : 4'd0) + 4'(beat_count);
      packet_header <= beat_header;
    end else if (link_down) begin
      in_packet   <= 1'b0;
      slots_taken <= 4'd0;
    end
  end

  first_beat_at_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire && !in_packet |-> slot_base == 4'd0)
  else $error("write packet starts at slot %0d", slot_base);

  header_stable_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire && in_packet |-> beat_header == packet_header)
  else $error("write header changed inside a packet");

  // Full beats of four until the last, which brings the slot count to MASK
  // plus the byte-enable slot of a partial write
  beat_count_matches_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> (beat_count != 3'd0) && (beat_last ?
      ((in_packet ? slots_taken : 4'd0) + 4'(beat_count) == packet_slots) :
      ((beat_count == 3'd4) && ((in_packet ? slots_taken : 4'd0) + 4'd4 < packet_slots))))
  else $error("write beat of %0d slots does not fit its header", beat_count);

endmodule
