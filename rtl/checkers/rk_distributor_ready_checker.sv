// A dispatched waiter always finds room in its ready queue
module rk_distributor_ready_checker (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic queue_ready
);

  push_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && push_valid |-> queue_ready)
  else $error("ready queue full at a dispatch");

endmodule
