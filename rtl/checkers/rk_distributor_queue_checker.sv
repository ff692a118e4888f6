// Bounds of the distributor's two-push queues
module rk_distributor_queue_checker #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       first_valid,
    input logic                       second_valid,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  int unsigned after;
  int unsigned occupied;

  assign occupied = int'(count);

  assign after = occupied + first_valid + second_valid - (m_valid && m_ready);

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupied <= DEPTH)
  else $error("count %0d exceeds depth %0d", count, DEPTH);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> after <= DEPTH)
  else $error("pushes overflow the queue: %0d after this cycle, depth %0d", after, DEPTH);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({first_valid, second_valid}))
  else $error("push valid is unknown");

  // Without a ready the head is taken at once or held unchanged
  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_valid && !m_ready |=> $stable(
      m_data
  ))
  else $error("queue head changed while waiting");

endmodule
