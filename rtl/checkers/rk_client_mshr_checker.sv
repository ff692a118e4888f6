// Client miss table invariants, bound into rk_client_mshr
`include "rk_defs.vh"

module rk_client_mshr_checker #(
    parameter ENTRIES = `RK_CLIENT_MSHRS
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [          ENTRIES-1:0] valid,
    input logic [          ENTRIES-1:0] acking,
    input logic [          ENTRIES-1:0] followed,
    input logic [          ENTRIES-1:0] behind,
    input logic [          ENTRIES-1:0] parked,
    input logic [`RK_CLIENT_MSHR_W-1:0] free_index,
    input logic [  `RK_LINE_ADDR_W-1:0] lines       [0:ENTRIES-1],
    input logic                         alloc_valid,
    input logic [  `RK_LINE_ADDR_W-1:0] alloc_line,
    input logic                         attach_valid,
    input logic                         match_any,
    input logic                         match_full,
    input logic                         comp_valid,
    input logic [`RK_CLIENT_MSHR_W-1:0] comp_index,
    input logic                         fill_take,
    input logic [`RK_CLIENT_MSHR_W-1:0] fill_index,
    input logic                         retire_valid,
    input logic [`RK_CLIENT_MSHR_W-1:0] retire_index,
    input logic                         issue_valid,
    input logic [`RK_CLIENT_MSHR_W-1:0] issue_index
);

  logic [ENTRIES-1:0] duplicate;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      duplicate[entry] = valid[entry] && !parked[entry] && (lines[entry] == alloc_line);
    end
  end

  // Parked reads sit in entries of their own, out of the CAM and never
  // issued, filled or retired. A new miss entry's line is in no other miss
  // entry, or a follow-up is chained behind the one entry of its line that
  // has none behind it yet
  one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !match_any |-> duplicate == '0)
  else $error("second miss entry for one line");

  one_chain_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && match_any |-> $onehot(
      duplicate & ~followed
  ))
  else $error("follow-up entry without exactly one entry to chain behind");

  // Entries of one line retire in the order they were opened, and the
  // pipeline sees a chained entry as a match of the retiring one
  follow_retires_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> !behind[retire_index])
  else $error("follow-up entry %0d retired before the entry ahead", retire_index);

  retire_sees_follower :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> match_any == followed[retire_index])
  else $error("retire of entry %0d misjudges the entry chained behind it", retire_index);

  // A tracker number is reused only after its CompAck has left
  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !valid[free_index] && !acking[free_index])
  else $error("miss entry %0d allocated while busy", free_index);

  attach_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_valid |-> match_any && !match_full && !alloc_valid)
  else $error("waiter attached without a matching entry with room");

  comp_to_valid :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid |-> valid[comp_index] && !parked[comp_index])
  else $error("Comp for idle entry %0d", comp_index);

  fill_to_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> valid[fill_index] && !parked[fill_index])
  else $error("fill beat for idle entry %0d", fill_index);

  retire_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> valid[retire_index] && !parked[retire_index])
  else $error("retire of idle entry %0d", retire_index);

  issue_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> valid[issue_index] && !parked[issue_index])
  else $error("request issued for idle entry %0d", issue_index);

endmodule
