// Tracker numbers and lines held in the handler's registers, bound into rk_host_handler
`include "rk_defs.vh"

module rk_host_handler_index_checker #(
    parameter TRACKERS = 128,
    parameter INDEX_W  = 7,
    parameter STATE_W  = 4,
    parameter LINE_W   = 45
) (
    input logic clk,
    input logic rst_n,

    // Tracker table
    input logic [ STATE_W-1:0] state      [TRACKERS],
    input logic [  LINE_W-1:0] table_line [TRACKERS],
    input logic [TRACKERS-1:0] table_write,

    // Next free tracker
    input logic                next_free_valid,
    input logic [ INDEX_W-1:0] next_free,
    input logic [TRACKERS-1:0] next_free_onehot,

    // Registers that hold a tracker number
    input logic               orphan_release,
    input logic [INDEX_W-1:0] orphan_index,
    input logic               hop_valid,
    input logic [INDEX_W-1:0] hop_tracker,
    input logic [ LINE_W-1:0] hop_line,
    input logic               hop_write,
    input logic               result_valid,
    input logic [INDEX_W-1:0] result_index,
    input logic               link_valid,
    input logic [INDEX_W-1:0] link_index,
    input logic [ LINE_W-1:0] link_line,
    input logic               inval_valid,
    input logic [INDEX_W-1:0] inval_index,
    input logic [ LINE_W-1:0] inval_line,
    input logic               ar_valid,
    input logic [INDEX_W-1:0] ar_index,
    input logic               aw_valid,
    input logic [INDEX_W-1:0] aw_index,
    input logic               rsp_valid,
    input logic [INDEX_W-1:0] rsp_index,

    // Invalidations and their acknowledgements
    input logic                          inval_taken,
    input logic                          inval_ack,
    input logic                          ack_head_valid,
    input logic [           INDEX_W-1:0] ack_index,
    input logic [$clog2(TRACKERS+1)-1:0] ack_order_count
);

  localparam [STATE_W-1:0] FREE = '0;

  next_free_is_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_free_valid |-> int'(next_free) < TRACKERS && state[next_free] == FREE &&
      next_free_onehot == TRACKERS'(1) << next_free)
  else
    $error(
        "next free tracker %0d is not free or not its one-hot %h",
        $sampled(
            next_free
        ),
        $sampled(
            next_free_onehot
        )
    );

  next_free_none :
  assert property (@(posedge clk) disable iff (!rst_n) !next_free_valid |-> next_free_onehot == '0)
  else $error("no free tracker, but the one-hot is %h", $sampled(next_free_onehot));

  orphan_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      orphan_release |-> int'(orphan_index) < TRACKERS)
  else $error("orphan release of tracker %0d", $sampled(orphan_index));

  // Tracker numbers in range wherever one is held
  logic indexes_ok;

  assign indexes_ok = (!hop_valid || int'(hop_tracker) < TRACKERS) &&
      (!result_valid || int'(result_index) < TRACKERS) &&
      (!link_valid || int'(link_index) < TRACKERS) &&
      (!inval_valid || int'(inval_index) < TRACKERS) &&
      (!ack_head_valid || int'(ack_index) < TRACKERS) && (!ar_valid || int'(ar_index) < TRACKERS) &&
      (!aw_valid || int'(aw_index) < TRACKERS) && (!rsp_valid || int'(rsp_index) < TRACKERS);

  trackers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) indexes_ok)
  else $error("a handler register holds a tracker number past %0d", TRACKERS - 1);

  // Line and kind carried beside a tracker number match its table entry
  hop_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      hop_valid |-> hop_line == table_line[hop_tracker] && hop_write == table_write[hop_tracker])
  else
    $error(
        "filter operation of tracker %0d carries line %h", $sampled(hop_tracker), $sampled(hop_line)
    );

  link_line_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> link_line == table_line[link_index])
  else
    $error("link stage of tracker %0d carries line %h", $sampled(link_index), $sampled(link_line));

  inval_line_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      inval_valid |-> inval_line == table_line[inval_index])
  else
    $error(
        "invalidation of tracker %0d carries line %h", $sampled(inval_index), $sampled(inval_line)
    );

  // One acknowledgement owed per invalidation taken, each waiting in the
  // head register or the order FIFO behind it
  logic [$clog2(TRACKERS+2)-1:0] owed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= '0;
    end else begin
      owed_reg <= owed_reg + inval_taken - inval_ack;
    end
  end

  acks_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(owed_reg) == int'(ack_order_count) + int'(ack_head_valid) &&
      (ack_order_count == '0 || ack_head_valid))
  else
    $error(
        "%0d acknowledgements owed, %0d queued behind head %b",
        $sampled(
            owed_reg
        ),
        $sampled(
            ack_order_count
        ),
        $sampled(
            ack_head_valid
        )
    );

endmodule
