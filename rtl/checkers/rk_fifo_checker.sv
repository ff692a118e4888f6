// FIFO occupancy and order rules, bound into rk_fifo and rk_fifo_ram
module rk_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter VALID_DELAY = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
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

  // A RAM FIFO may offer its head one cycle after the count says it holds one
  generate
    if (VALID_DELAY == 0) begin : g_valid_now
      valid_when_held :
      assert property (@(posedge clk) disable iff (!rst_n) m_valid == (count != 0))
      else $error("m_valid does not match the count");
    end else begin : g_valid_next
      valid_when_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && count != 0 && !m_valid |=> m_valid)
      else $error("held word not offered in the next cycle");
    end
  endgenerate

  // Tracked token: the first push while none is tracked, with the number of
  // words ahead of it
  logic                       tracking_reg;
  logic [          WIDTH-1:0] token_reg;
  logic [$clog2(DEPTH+1)-1:0] ahead_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      if (pop) begin
        tracking_reg <= ahead_reg != '0;
        ahead_reg <= ahead_reg - 1'b1;
      end
    end else if (push) begin
      tracking_reg <= 1'b1;
      token_reg <= s_data;
      ahead_reg <= count - pop;
    end
  end

  token_held :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_reg |-> ahead_reg < count)
  else $error("tracked word lost with %0d words ahead of it", $sampled(ahead_reg));

  token_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking_reg && ahead_reg == '0 && m_valid |-> m_data === token_reg)
  else $error("head word %h is not the tracked word %h", $sampled(m_data), $sampled(token_reg));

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
