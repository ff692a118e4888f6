// Device-range proxy rules, bound into rk_proxy
`include "rk_defs.vh"

module rk_proxy_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        link_up,
    input logic                        home_request,
    input logic                        request_room,
    input logic                        accept_push,
    input logic                        accept_room,
    input logic                        answer_push,
    input logic                        answer_room,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic [      `RK_SLOT_W-1:0] req_header,
    input logic                        wrt_valid,
    input logic                        wrt_ready,
    input logic [      `RK_SLOT_W-1:0] wrt_header,
    input logic [`RK_SLOT_COUNT_W-1:0] wrt_count,
    input logic                        wrt_last,
    input logic                        link_rsp_valid,
    input logic                        link_rsp_ready,
    input logic [      `RK_SLOT_W-1:0] link_rsp_header,
    input logic                        prsp_valid,
    input logic                        prsp_ready,
    input logic [    `RK_FAB_OP_W-1:0] prsp_op,
    input logic [   `RK_FAB_TXN_W-1:0] prsp_txn,
    input logic                        pdat_valid,
    input logic                        pdat_ready,
    input logic [   `RK_FAB_TXN_W-1:0] pdat_txn,
    input logic                        pdat_half,
    input logic                        recall_valid,
    input logic                        recall_ready,
    input logic [ `RK_LINE_ADDR_W-1:0] recall_line
);

  // The home stays within the credits we returned
  home_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) home_request |-> request_room)
  else $error("home request beyond returned credits");

  // Queues hold one entry per tag and never overflow
  accept_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept_push |-> accept_room)
  else $error("MemWrAccept queue overflow");

  answer_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_room)
  else $error("answer queue overflow");

  // Link channels hold until taken, across link_down too
  req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid && !req_ready |=> req_valid && $stable(req_header))
  else $error("MemRead or MemClaim changed before it was taken");

  wrt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wrt_valid && !wrt_ready |=> wrt_valid && $stable({wrt_header, wrt_count, wrt_last}))
  else $error("MemWrite beat changed before it was taken");

  // While the link is down only a beat offered before, or the second beat of
  // a MemWrite whose first has left, may be offered
  req_none_new_while_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !(req_valid && !req_ready) |=> link_up || !req_valid)
  else $error("MemRead or MemClaim offered while the link is down");

  wrt_none_new_while_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !(wrt_valid && (!wrt_ready || !wrt_last)) |=> link_up || !wrt_valid)
  else $error("MemWrite offered while the link is down");

  // The tag table sends an unanswered request again after bring-up, so a
  // beat kept across link_down must be taken, and dropped, before then
  req_taken_while_down :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !link_up |-> req_ready)
  else $error("MemRead or MemClaim not taken while the link is down");

  wrt_taken_while_down :
  assert property (@(posedge clk) disable iff (!rst_n) wrt_valid && !link_up |-> wrt_ready)
  else $error("MemWrite beat not taken while the link is down");

  wrt_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrt_valid |-> (wrt_count != 3'd0 && wrt_count <= 3'd4 && (wrt_last || wrt_count == 3'd4)))
  else $error("MemWrite beat with a bad slot count");

  link_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && link_rsp_valid && !link_rsp_ready |=> link_rsp_valid && $stable(link_rsp_header))
  else $error("RecallAck or DeviceFlushDone changed before it was taken");

  link_rsp_none_new_while_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !(link_rsp_valid && !link_rsp_ready) |=> link_up || !link_rsp_valid)
  else $error("RecallAck or DeviceFlushDone offered while the link is down");

  // Fabric port sides hold until taken
  prsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && prsp_valid && !prsp_ready |=> prsp_valid && $stable({prsp_op, prsp_txn}))
  else $error("answer to the home changed before it was taken");

  pdat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pdat_valid && !pdat_ready |=> pdat_valid && $stable({pdat_txn, pdat_half}))
  else $error("MEM_READ beat changed before it was taken");

  recall_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && recall_valid && !recall_ready |=> recall_valid && $stable(recall_line))
  else $error("RecallLine changed before it was taken");

endmodule
