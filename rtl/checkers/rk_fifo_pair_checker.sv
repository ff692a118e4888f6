// Bank balance and word order of rk_fifo_ram_pair
module rk_fifo_pair_checker #(
    parameter WIDTH = 16,
    parameter DEPTH = 1024,
    localparam COUNT_W = $clog2(DEPTH + 1),
    localparam BANK_COUNT_W = $clog2(DEPTH / 2 + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    first_valid,
    input logic [       WIDTH-1:0] first_data,
    input logic                    second_valid,
    input logic [       WIDTH-1:0] second_data,
    input logic                    s_ready,
    input logic                    m_valid,
    input logic                    m_ready,
    input logic [       WIDTH-1:0] m_data,
    input logic [     COUNT_W-1:0] count,
    input logic                    push_bank,
    input logic                    pop_bank,
    input logic [             1:0] bank_push,
    input logic [             1:0] bank_ready,
    input logic [BANK_COUNT_W-1:0] bank_count_0,
    input logic [BANK_COUNT_W-1:0] bank_count_1
);

  logic pop;
  int   head_count;
  int   other_count;

  assign pop = m_valid && m_ready;
  assign head_count = pop_bank ? int'(bank_count_1) : int'(bank_count_0);
  assign other_count = pop_bank ? int'(bank_count_0) : int'(bank_count_1);

  // A word pushed into a full bank would be lost and reorder the rest. The
  // user bounds the count, and s_ready alone is too strict for that, since
  // one bank fills a word ahead of the other.
  bank_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_push & ~bank_ready) == '0)
  else $error("word pushed into a full bank");

  ready_when_both_have_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ready == (int'(bank_count_0) < DEPTH / 2 && int'(bank_count_1) < DEPTH / 2))
  else $error("s_ready does not match the room in the banks");

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("count %0d exceeds depth %0d", count, DEPTH);

  // The bank at the pop turn holds the oldest word, and at most one more
  banks_balanced :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_count == other_count || head_count == other_count + 1)
  else $error("banks hold %0d and %0d words", bank_count_0, bank_count_1);

  push_turn_follows :
  assert property (@(posedge clk) disable iff (!rst_n) push_bank == (pop_bank ^ count[0]))
  else $error("push turn does not follow the pop turn and the count");

  held_word_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && count != 0 && !m_valid |=> m_valid)
  else $error("held word not offered in the next cycle");

  // Tracked token: the last word pushed in a cycle while none is tracked,
  // with the number of words ahead of it, so that a second word is checked
  // behind the first of its cycle
  logic               tracking_reg;
  logic [  WIDTH-1:0] token_reg;
  logic [COUNT_W-1:0] ahead_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      if (pop) begin
        tracking_reg <= ahead_reg != '0;
        ahead_reg <= ahead_reg - 1'b1;
      end
    end else if (first_valid || second_valid) begin
      tracking_reg <= 1'b1;
      token_reg <= second_valid ? second_data : first_data;
      ahead_reg <= count - COUNT_W'(pop) + COUNT_W'(first_valid && second_valid);
    end
  end

  token_held :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_reg |-> ahead_reg < count)
  else $error("tracked word lost with %0d words ahead of it", $sampled(ahead_reg));

  token_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking_reg && ahead_reg == '0 && m_valid |-> m_data === token_reg)
  else $error("head word %h is not the tracked word %h", $sampled(m_data), $sampled(token_reg));

endmodule
