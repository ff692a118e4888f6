// FIFO occupancy rules, bound into rk_fifo and rk_fifo_ram
module rk_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic                       push;
  logic                       pop;
  logic [$clog2(DEPTH+1)-1:0] expected_count;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign expected_count = count + push - pop;

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("count %0d exceeds depth %0d", count, DEPTH);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(count) < DEPTH)
  else $error("push accepted while full");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> count != 0)
  else $error("m_valid while empty");

  count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> count == $past(expected_count))
  else $error("count does not follow pushes and pops");

  ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (int'(count) < DEPTH))
  else $error("s_ready does not match the free space");

  rk_valid_ready_checker #(
      .WIDTH(WIDTH)
  ) u_output (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

endmodule
