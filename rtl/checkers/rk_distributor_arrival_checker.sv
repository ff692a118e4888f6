// Arrived and fresh lookup taken a cycle ahead of the attach agrees with the tables
module rk_distributor_arrival_checker #(
    parameter int MASK_W  = 8,
    parameter int COUNT_W = 11
) (
    input logic               clk,
    input logic               rst_n,
    input logic               attach_valid,
    input logic [ MASK_W-1:0] lookup_arrived,
    input logic               lookup_fresh,
    input logic [ MASK_W-1:0] table_arrived,
    input logic [COUNT_W-1:0] table_count
);

  arrived_matches :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid |->
      lookup_arrived == table_arrived)
  else
    $error("arrived lookup 0x%0h, table 0x%0h", $sampled(lookup_arrived), $sampled(table_arrived));

  fresh_matches :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid |->
      lookup_fresh == (table_count == '0))
  else
    $error(
        "fresh lookup %0b, table waiter count %0d", $sampled(lookup_fresh), $sampled(table_count)
    );

endmodule
