// Round-robin grant rules, bound into rk_arb_rr
module rk_arb_checker #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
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

  // A held request is served within N advances
  genvar requester;
  generate
    for (requester = 0; requester < N; requester++) begin : g_wait
      logic [$clog2(N+1)-1:0] passed_reg;

      always_ff @(posedge clk) begin
        if (!rst_n || !request[requester] || (grant[requester] && advance)) begin
          passed_reg <= '0;
        end else if (advance && grant != '0) begin
          passed_reg <= passed_reg + 1'b1;
        end
      end

      wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) request[requester] |-> passed_reg < N)
      else $error("request %0d passed over %0d times", requester, $sampled(passed_reg));
    end
  endgenerate

endmodule
