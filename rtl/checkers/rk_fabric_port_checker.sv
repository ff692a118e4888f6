// Fabric port credit and channel rules, bound into rk_fabric_port
`include "rk_defs.vh"

module rk_fabric_port_checker #(
    parameter RECALL_TRACKERS = 32
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               snp_in,
    input logic                               snp_room,
    input logic                               rsp_in,
    input logic                               rsp_room,
    input logic                               dat_in,
    input logic                               dat_room,
    input logic                               req_out,
    input logic                               req_recall,
    input logic [           `RK_FAB_OP_W-1:0] req_op,
    input logic                               recall_done,
    input logic [        RECALL_TRACKERS-1:0] tracker_busy,
    input logic [$clog2(RECALL_TRACKERS)-1:0] done_tracker,
    input logic                               recall_send,
    input logic                               normal_send
);

  // The home never sends past the credits we returned
  snoop_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) snp_in |-> snp_room)
  else $error("snoop beyond returned credits");

  response_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in |-> rsp_room)
  else $error("response beyond returned credits");

  data_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) dat_in |-> dat_room)
  else $error("data beat beyond returned credits");

  // RecallLine goes only in the recall class, everything else only outside it
  recall_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_out |-> (req_recall == (req_op == `RK_FAB_RECALL_LINE)))
  else $error("request in the wrong credit class");

  one_request_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(recall_send && normal_send))
  else $error("two requests in one cycle");

  recall_done_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) recall_done |-> tracker_busy[done_tracker])
  else $error("RecallDone for an idle recall tracker");

endmodule
