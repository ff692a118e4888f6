// Credit counter range rules, bound into rk_credit_counter
module rk_credit_checker #(
    parameter WIDTH = 9
) (
    input logic             clk,
    input logic             rst_n,
    input logic             load,
    input logic [WIDTH-1:0] add,
    input logic [WIDTH-1:0] sub,
    input logic [WIDTH-1:0] count
);

  logic [WIDTH:0] available;

  assign available = {1'b0, count} + {1'b0, add};

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !load |-> {1'b0, sub} <= available)
  else $error("credits taken below zero");

  no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !load |-> available - {1'b0, sub} < (1 << WIDTH))
  else $error("credit count wraps");

endmodule
