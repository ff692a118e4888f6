// Flits from one link port to its peer, bound into a testbench that joins two ports
`include "rk_defs.vh"

module rk_link_pair_checker #(
    parameter WIDTH = `RK_PAYLOAD_W
) (
    input logic             clk,
    input logic             sender_rst_n,
    input logic             sender_up,
    input logic             taken,
    input logic [WIDTH-1:0] taken_payload,
    input logic             receiver_rst_n,
    input logic             receiver_up,
    input logic             delivered,
    input logic [WIDTH-1:0] delivered_payload
);

  // Flits taken and not yet delivered, oldest first. A flit taken while both
  // ends are up must arrive. A reset or link down at either end marks every
  // flit still expected as one that may be lost, and a delivery skips such
  // flits only up to the one it matches.
  //
  // A flit taken before a reset of the receiver belongs to a session the
  // receiver has left and must never arrive, and neither may one the sender
  // takes before its link goes down for that reset. Such flits are not
  // followed, so their delivery is reported as extra or out of order.
  logic [WIDTH-1:0] expected_q   [$];
  bit               must_q       [$];
  logic             both_up;
  logic             stale_reg;
  logic             extra_reg;
  logic             mismatch_reg;
  logic [WIDTH-1:0] wanted_reg;

  assign both_up = sender_rst_n && receiver_rst_n && sender_up && receiver_up;

  always @(posedge clk) begin
    extra_reg    <= 1'b0;
    mismatch_reg <= 1'b0;
    if (!receiver_rst_n) begin
      expected_q.delete();
      must_q.delete();
      stale_reg <= 1'b1;
    end else if (!sender_rst_n || !sender_up) begin
      stale_reg <= 1'b0;
    end
    if (!both_up) begin
      foreach (must_q[index]) must_q[index] = 1'b0;
    end
    if (delivered && receiver_rst_n) begin
      while (expected_q.size() != 0 && expected_q[0] !== delivered_payload && !must_q[0]) begin
        void'(expected_q.pop_front());
        void'(must_q.pop_front());
      end
      if (expected_q.size() == 0) begin
        extra_reg <= 1'b1;
      end else if (expected_q[0] !== delivered_payload) begin
        mismatch_reg <= 1'b1;
        wanted_reg   <= expected_q[0];
      end else begin
        void'(expected_q.pop_front());
        void'(must_q.pop_front());
      end
    end
    if (taken && sender_rst_n && receiver_rst_n && !stale_reg) begin
      expected_q.push_back(taken_payload);
      must_q.push_back(both_up);
    end
  end

  nothing_extra :
  assert property (@(posedge clk) disable iff (!sender_rst_n || !receiver_rst_n) !extra_reg)
  else $error("peer delivered a flit that was never taken");

  token_in_order :
  assert property (@(posedge clk) disable iff (!sender_rst_n || !receiver_rst_n) !mismatch_reg)
  else $error("peer delivered a flit out of order, expected %h", $sampled(wanted_reg));

endmodule
