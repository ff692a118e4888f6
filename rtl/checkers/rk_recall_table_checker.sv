// Recall tracker invariants, bound into rk_recall_table
`include "rk_defs.vh"

module rk_recall_table_checker #(
    parameter TRACKERS = 32,
    parameter SET_W = 10,
    parameter TRACKER_W = 5,
    parameter ANSWER_W = 10
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         link_up,
    input logic [                  3:0] state          [TRACKERS],
    input logic [`RK_REGION_ADDR_W-1:0] region         [TRACKERS],
    input logic                         claim_valid,
    input logic [        TRACKER_W-1:0] claim_tracker,
    input logic                         release_valid,
    input logic [        TRACKER_W-1:0] release_tracker,
    input logic [         TRACKERS-1:0] blocked,
    input logic                         offer_load,
    input logic [        TRACKER_W-1:0] offer_index,
    input logic                         offer_valid,
    input logic [        TRACKER_W-1:0] offer_tracker,
    input logic [         ANSWER_W-1:0] answers_sum,
    input logic [         ANSWER_W-1:0] answers_sent,
    input logic [   $clog2(TRACKERS):0] busy_count
);

  localparam [3:0] FREE = 4'd0;
  localparam [3:0] SNAP = 4'd1;
  localparam [3:0] READY = 4'd4;
  localparam [3:0] OFFERED = 4'd5;
  localparam [3:0] COMPLETING = 4'd8;

  int   busy;
  logic shared_set;

  always_comb begin
    busy       = 0;
    shared_set = 1'b0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (state[tracker] != FREE) begin
        busy++;
      end
      for (int other = tracker + 1; other < TRACKERS; other++) begin
        if (state[tracker] > SNAP && state[other] > SNAP &&
            region[tracker][SET_W-1:0] == region[other][SET_W-1:0]) begin
          shared_set = 1'b1;
        end
      end
    end
  end

  claim_only_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid |-> state[claim_tracker] == FREE)
  else $error("recall tracker %0d claimed while busy", claim_tracker);

  release_only_completing :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> state[release_tracker] == COMPLETING)
  else $error("recall tracker %0d released before its completion", release_tracker);

  busy_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(busy_count) == busy)
  else $error("recalls in flight %0d, trackers busy %0d", busy_count, busy);

  one_recall_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_set)
  else $error("two recall trackers on one set");

  offer_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_load |-> state[offer_index] == READY && !blocked[offer_index] && link_up)
  else $error("recall tracker %0d offered while blocked", offer_index);

  offer_tracker_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid |-> state[offer_tracker] == OFFERED)
  else $error("Recall offered for tracker %0d, which is not offered", offer_tracker);

  answers_counted :
  assert property (@(posedge clk) disable iff (!rst_n) link_up |-> answers_sent <= answers_sum)
  else $error("link port sent more answers than it took");

endmodule
