// ID-list lookup taken a cycle ahead of the attach agrees with the table
module rk_distributor_lookup_checker #(
    parameter int WAITER_W = 10
) (
    input logic                clk,
    input logic                rst_n,
    input logic                attach_valid,
    input logic                lookup_busy,
    input logic [WAITER_W-1:0] lookup_tail,
    input logic                table_busy,
    input logic [WAITER_W-1:0] table_tail
);

  busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid |-> lookup_busy == table_busy)
  else $error("looked-up list busy %0b, table %0b", $sampled(lookup_busy), $sampled(table_busy));

  tail_matches :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid && table_busy |->
      lookup_tail == table_tail)
  else $error("looked-up list tail %0d, table %0d", $sampled(lookup_tail), $sampled(table_tail));

endmodule
