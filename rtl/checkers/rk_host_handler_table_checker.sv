// Line chain and recall snapshot rules of the handler's tracker table
module rk_host_handler_table_checker #(
    parameter TRACKERS = 128
) (
    input logic                clk,
    input logic                rst_n,
    input logic                link_valid,
    input logic [TRACKERS-1:0] chain_hit,
    input logic                snap_valid,
    input logic [TRACKERS-1:0] snap_hit,
    input logic [TRACKERS-1:0] block
);

  one_predecessor :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> $onehot0(chain_hit))
  else $error("a line chain has two tails");

  one_recall_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> (snap_hit & block) == '0)
  else $error("a tracker was snapshot by a second recall before its answer");

endmodule
