// Writeback buffer bounds, bound into rk_client_wbuf
`include "rk_defs.vh"

module rk_client_wbuf_checker #(
    parameter ENTRIES = `RK_WRITEBACK_ENTRIES
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        ENTRIES-1:0] valid,
    input logic [`RK_LINE_ADDR_W-1:0] lines      [0:ENTRIES-1],
    input logic                       alloc_valid,
    input logic [`RK_LINE_ADDR_W-1:0] alloc_line,
    input logic [     `RK_MASK_W-1:0] alloc_dirty,
    input logic [                4:0] alloc_index,
    input logic [     `RK_MASK_W-1:0] dirty      [0:ENTRIES-1],
    input logic                       req_valid,
    input logic [                4:0] req_head,
    input logic [`RK_LINE_ADDR_W-1:0] req_line,
    input logic [     `RK_MASK_W-1:0] req_mask,
    input logic                       ack_valid,
    input logic [                4:0] ack_index,
    input logic                       snoop_read,
    input logic                       match_any,
    input logic                       sending,
    input logic [                4:0] send_index
);

  logic [ENTRIES-1:0] duplicate;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      duplicate[entry] = valid[entry] && (lines[entry] == alloc_line);
    end
  end

  // Each entry keeps the dirty sectors it was given until it is freed, and
  // its WriteBack asks for exactly those
  logic [`RK_LINE_ADDR_W-1:0] given_line    [0:ENTRIES-1];
  logic [     `RK_MASK_W-1:0] given_dirty   [0:ENTRIES-1];
  logic [        ENTRIES-1:0] dirty_changed;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      given_line[alloc_index]  <= alloc_line;
      given_dirty[alloc_index] <= alloc_dirty;
    end
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      dirty_changed[entry] = valid[entry] && (dirty[entry] != given_dirty[entry]);
    end
  end

  dirty_kept :
  assert property (@(posedge clk) disable iff (!rst_n) dirty_changed == '0)
  else $error("writeback entries %b lost or gained dirty sectors", $sampled(dirty_changed));

  writeback_asks_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> valid[req_head] && (req_line == given_line[req_head]) &&
      (req_mask == given_dirty[req_head]))
  else $error("WriteBack of entry %0d asks for %b", req_head, req_mask);

  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !valid[alloc_index])
  else $error("writeback entry %0d allocated twice", alloc_index);

  one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> duplicate == '0)
  else $error("line already waiting in the writeback buffer");

  ack_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> valid[ack_index])
  else $error("WbAck for idle entry %0d", ack_index);

  // WbAck may come before the data has left, and the entry must outlive both
  sent_from_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) sending |-> valid[send_index])
  else $error("writeback entry %0d freed while its data is sent", send_index);

  snoop_read_matched :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_read |-> match_any)
  else $error("snoop read of the buffer without a match");

endmodule
