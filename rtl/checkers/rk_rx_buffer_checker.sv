// Receive buffer rules: credit-respecting peer, queue bounds, output handshake
`include "rk_defs.vh"

module rk_rx_buffer_checker #(
    parameter DEPTH  = 256,
    parameter BEAT_W = `RK_SLOT_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic [`RK_SLOT_COUNT_W-1:0] in_count,
    input logic [`RK_SLOT_COUNT_W-1:0] release_count,
    input logic                        m_valid,
    input logic                        m_ready,
    input logic [          BEAT_W-1:0] m_beat,
    input logic [`RK_SLOT_COUNT_W-1:0] m_count
);

  // Entries received and not yet released
  localparam HELD_W = $clog2(DEPTH + 1) + 2;

  logic [HELD_W-1:0] held_reg;
  logic [HELD_W-1:0] arriving;
  logic [HELD_W-1:0] leaving;

  assign arriving = HELD_W'(in_count);
  assign leaving  = HELD_W'(release_count);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_reg <= '0;
    end else begin
      held_reg <= held_reg + arriving - leaving;
    end
  end

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) 32'(held_reg + arriving) <= DEPTH)
  else $error("peer sent past its credits: %0d entries held, %0d arriving", held_reg, in_count);

  release_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (release_count <= 3'd4) && (leaving <= held_reg + arriving))
  else $error("more entries released than held");

  // A beat offered in the link_down cycle or in a reset cycle is dropped, so
  // valid may fall after it
  output_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      rst_n && m_valid && !m_ready && !flush |=> m_valid && $stable(
      m_beat
  ))
  else $error("receive channel changed before it was taken");

  beat_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      m_valid |-> (m_count != 3'd0) && (m_count <= 3'd4))
  else $error("beat of %0d slots", m_count);

endmodule
