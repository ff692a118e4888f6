// Receive slot queue bounds
`include "rk_defs.vh"

module rk_rx_slot_queue_checker #(
    parameter DEPTH       = 256,
    parameter STAGE_DEPTH = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             ram_write,
    input logic [     `RK_SLOT_COUNT_W-1:0] in_count,
    input logic [      $clog2(DEPTH+1)-1:0] ram_count,
    input logic [$clog2(STAGE_DEPTH+1)-1:0] stage_count,
    input logic [     `RK_SLOT_COUNT_W-1:0] landing_count,
    input logic [     `RK_SLOT_COUNT_W-1:0] push_count,
    input logic [     `RK_SLOT_COUNT_W-1:0] pop_count
);

  bank_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      ram_write |-> 32'(ram_count) + 32'(in_count) <= DEPTH)
  else $error("slot banks overflow");

  stage_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      32'(stage_count) + 32'(push_count) <= STAGE_DEPTH)
  else $error("slot stage overflows");

  stage_pop :
  assert property (@(posedge clk) disable iff (!rst_n || flush) 32'(pop_count) <= 32'(stage_count))
  else $error("more slots popped than staged");

  landing_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) landing_count <= 3'd4)
  else $error("more than four slots read in a cycle");

endmodule
