// MSHR and waiter-slot bounds, bound into rk_coalescer_slots
`include "rk_defs.vh"

module rk_coalescer_slots_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc,
    input logic                  alloc_ready,
    input logic                  take_waiter,
    input logic                  fresh_left,
    input logic                  free_valid,
    input logic                  free_push,
    input logic                  free_push_ready,
    input logic [  `RK_MSHR_W:0] mshr_free,
    input logic [`RK_WAITER_W:0] waiter_free
);

  alloc_has_free_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_ready)
  else $error("MSHR allocated with none free");

  waiter_slot_available :
  assert property (@(posedge clk) disable iff (!rst_n) take_waiter && !fresh_left |-> free_valid)
  else $error("waiter slot taken from an empty free queue");

  waiter_free_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_push_ready)
  else $error("freed waiter slot lost");

  free_counts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_free <= `RK_MSHRS && waiter_free <= `RK_WAITERS)
  else $error("free count above the pool size");

endmodule
