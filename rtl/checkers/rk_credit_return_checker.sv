// Fabric credit return debt, bound into rk_fabric_credit_return
module rk_credit_return_checker #(
    parameter DEPTH  = 16,
    parameter OWED_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic [OWED_W-1:0] owed
);

  owed_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= DEPTH)
  else $error("%0d credits owed to a buffer of %0d", $sampled(owed), DEPTH);

endmodule
