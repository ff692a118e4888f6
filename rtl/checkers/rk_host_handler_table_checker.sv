// Line chain and recall snapshot rules of the handler's tracker table
`include "rk_defs.vh"

module rk_host_handler_table_checker #(
    parameter TRACKERS = 128,
    parameter STATE_W = 4,
    parameter [STATE_W-1:0] ORDER = 4'd5
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [           STATE_W-1:0] state     [TRACKERS],
    input logic [`RK_HOST_TRACKER_W-1:0] pred      [TRACKERS],
    input logic [          TRACKERS-1:0] chain,
    input logic                          link_valid,
    input logic [          TRACKERS-1:0] chain_hit,
    input logic                          snap_valid,
    input logic [          TRACKERS-1:0] snap_hit,
    input logic [          TRACKERS-1:0] block,
    input logic [   `RK_LINE_ADDR_W-1:0] line      [TRACKERS],
    input logic [          TRACKERS-1:0] tail
);

  one_predecessor :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> $onehot0(chain_hit))
  else $error("a line chain has two tails");

  // A waiting tracker is woken by the end of its predecessor's access
  function automatic logic waits_on_chained();
    waits_on_chained = 1'b1;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (state[entry] == ORDER &&
          (int'(pred[entry]) >= TRACKERS || int'(pred[entry]) == entry || !chain[pred[entry]])) begin
        waits_on_chained = 1'b0;
      end
    end
  endfunction

  order_waits_on_chained :
  assert property (@(posedge clk) disable iff (!rst_n) waits_on_chained())
  else $error("a tracker waits in ORDER on a predecessor whose access has ended");

  // A waiting tracker's predecessor holds its line and is not the tail
  logic [TRACKERS-1:0] chain_ok;

  always_comb begin
    for (int entry = 0; entry < TRACKERS; entry++) begin
      chain_ok[entry] = state[entry] != ORDER ||
          (line[pred[entry]] == line[entry] && !tail[pred[entry]]);
    end
  end

  line_chains :
  assert property (@(posedge clk) disable iff (!rst_n) &chain_ok)
  else $error("trackers %b wait on a tracker of another line or on a tail", $sampled(~chain_ok));

  one_recall_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> (snap_hit & block) == '0)
  else $error("a tracker was snapshot by a second recall before its answer");

endmodule
