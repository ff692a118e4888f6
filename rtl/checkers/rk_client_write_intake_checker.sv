// Write intake pointers, bound into rk_client_write_intake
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
    input logic             read_valid,
    input logic [PTR_W-1:0] read_pointer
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

endmodule
