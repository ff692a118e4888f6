// Round-robin grant rules, bound into rk_arb_rr
module rk_arb_checker #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic [N-1:0] grant
);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("arbiter grant %b has more than one bit", $sampled(grant));

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("arbiter grant %b outside the requests %b", $sampled(grant), $sampled(request));

  grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) request != '0 |-> grant != '0)
  else $error("arbiter gave no grant to requests %b", $sampled(request));

endmodule
