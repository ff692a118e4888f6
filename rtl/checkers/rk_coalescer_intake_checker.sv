// Write address queue and intake turns, bound into rk_coalescer_intake
`include "rk_defs.vh"

module rk_coalescer_intake_checker #(
    parameter AW_QUEUE_DEPTH = 4,
    parameter COUNT_W = $clog2(AW_QUEUE_DEPTH + 1),
    parameter HEAD_W = `RK_AXI_ID_W + `RK_AXI_ADDR_W + `RK_AXI_LEN_W + `RK_AXI_SIZE_W +
    `RK_AXI_BURST_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ar_take,
    input logic                      aw_take,
    input logic                      aw_enter,
    input logic                      aw_push,
    input logic                      head_take,
    input logic                      head_legal,
    input logic                      reject_done,
    input logic [       COUNT_W-1:0] queue_count,
    input logic [       COUNT_W-1:0] released_count,
    input logic [AW_QUEUE_DEPTH-1:0] queue_legal,
    input logic [        HEAD_W-1:0] head
);

  logic [COUNT_W-1:0] rejected_queued;
  logic [COUNT_W-1:0] count_next;
  logic               head_waits;
  logic [   HEAD_W:0] head_state;

  assign rejected_queued = queue_count - COUNT_W'($countones(queue_legal));
  assign count_next = queue_count + COUNT_W'(aw_push) - COUNT_W'(head_take);
  assign head_waits = (queue_count != 0) && !head_take;
  assign head_state = {head_legal, head};

  queue_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= AW_QUEUE_DEPTH)
  else $error("AW queue holds %0d entries, above its depth %0d", queue_count, AW_QUEUE_DEPTH);

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> queue_count < AW_QUEUE_DEPTH)
  else $error("AW pushed into a full queue");

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> queue_count != 0)
  else $error("AW queue popped while empty");

  queue_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> queue_count == $past(count_next))
  else $error("AW queue count does not follow pushes and pops");

  queued_writes_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(queue_legal) <= queue_count)
  else $error("more queued writes marked than entries");

  // A reset of one edge empties the queue, so the attempt at that edge is skipped
  head_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && head_waits |=> $stable(head_state))
  else $error("AW queue head changed before it was taken");

  released_within_rejected :
  assert property (@(posedge clk) disable iff (!rst_n) released_count <= rejected_queued)
  else $error("%0d rejected writes released with %0d queued", released_count, rejected_queued);

  release_has_rejected_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject_done && !(head_take && !head_legal) |-> released_count < rejected_queued)
  else $error("last W beat of a rejected write with no rejected AW waiting for it");

  rejected_enters_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_take && !head_legal |-> released_count != 0)
  else $error("rejected AW entered the intake before its last W beat");

  queue_keeps_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_enter |-> queue_count == 0)
  else $error("AW entered the intake past queued AWs");

  one_intake_load :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ar_take, aw_enter, head_take}))
  else $error("more than one operation loaded into the intake register");

  one_address_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_take && aw_take))
  else $error("AR and AW taken in the same cycle");

endmodule
