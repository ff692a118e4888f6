// Valid/ready handshake rules for one channel
// The antecedents also test rst_n, because an attempt that starts in a reset
// cycle must not judge the cycle after it, whatever the simulator does with
// disable iff at that edge.
module rk_valid_ready_checker #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("valid is unknown out of reset");

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(ready))
  else $error("ready is unknown while valid is asserted");

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> valid)
  else $error("valid dropped before ready");

  data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> $stable(data))
  else $error("data changed while valid waited for ready");

endmodule
