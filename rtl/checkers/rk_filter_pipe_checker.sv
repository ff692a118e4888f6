// Set pipeline invariants, bound into rk_filter_pipe
`include "rk_defs.vh"

module rk_filter_pipe_checker #(
    parameter SETS = 1024,
    parameter SET_W = 10,
    parameter TAG_W = 32,
    parameter ENTRY_W = 42,
    parameter ROW_W = 336
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init,
    input logic             port_busy,
    input logic             issue_read,
    input logic [      4:0] issues,
    input logic             s2_valid,
    input logic [      2:0] s2_kind,
    input logic [SET_W-1:0] s2_set,
    input logic [      2:0] s2_way,
    input logic             s2_held,
    input logic [ROW_W-1:0] row,
    input logic [ROW_W-1:0] new_row,
    input logic             modifies,
    input logic             start,
    input logic [      2:0] start_at,
    input logic             release_now,
    input logic             push_valid,
    input logic             push_ready
);

  localparam WAYS = `RK_FILTER_WAYS;
  localparam TAG_LSB = `RK_MASK_W;
  localparam STATE_LSB = `RK_MASK_W + TAG_W;
  localparam [2:0] KIND_DONE = 3'd0;

  function automatic logic [`RK_FILTER_STATE_W-1:0] state_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+TAG_LSB+:TAG_W];
  endfunction

  function automatic logic [`RK_MASK_W-1:0] present_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+:`RK_MASK_W];
  endfunction

  // Row rules: one entry per region, one recall per set, legal states
  logic row_duplicate;
  logic row_two_recalls;
  logic row_bad_entry;
  int   recalling;

  always_comb begin
    row_duplicate = 1'b0;
    row_bad_entry = 1'b0;
    recalling     = 0;
    for (int way = 0; way < WAYS; way++) begin
      if (state_of(new_row, way) == `RK_FILTER_RECALLING) begin
        recalling++;
      end
      if (state_of(
              new_row, way
          ) == 2'd3 || (state_of(
              new_row, way
          ) != `RK_FILTER_INVALID && present_of(
              new_row, way
          ) == '0)) begin
        row_bad_entry = 1'b1;
      end
      for (int other = way + 1; other < WAYS; other++) begin
        if (state_of(
                new_row, way
            ) != `RK_FILTER_INVALID && state_of(
                new_row, other
            ) != `RK_FILTER_INVALID && tag_of(
                new_row, way
            ) == tag_of(
                new_row, other
            )) begin
          row_duplicate = 1'b1;
        end
      end
    end
    row_two_recalls = recalling > 1;
  end

  // Our own copy of every set as the pipeline last decided it
  logic [ROW_W-1:0] shadow_reg[SETS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        shadow_reg[set] <= '0;
      end
    end else if (s2_valid && modifies) begin
      shadow_reg[s2_set] <= new_row;
    end
  end

  newest_row_at_decide :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && !s2_held |-> row == shadow_reg[s2_set])
  else $error("set %0d decided on a stale row", s2_set);

  one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issues))
  else $error("two operations issued in one cycle");

  no_read_on_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) port_busy |-> !issue_read)
  else $error("set RAM read in a write-back cycle");

  no_issue_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) init |-> !issue_read)
  else $error("set RAM read while it is cleared");

  one_region_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && modifies |-> !row_duplicate)
  else $error("set %0d holds one region twice", s2_set);

  one_recall_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && modifies |-> !row_two_recalls)
  else $error("set %0d has two recalls", s2_set);

  legal_entries :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && modifies |-> !row_bad_entry)
  else $error("set %0d has an illegal entry", s2_set);

  completion_finds_recall :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_kind == KIND_DONE |-> state_of(
      row, int'(s2_way)
  ) == `RK_FILTER_RECALLING)
  else $error("recall completion of set %0d way %0d finds no recalling entry", s2_set, s2_way);

  victim_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_of(
      row, int'(start_at)
  ) == `RK_FILTER_VALID)
  else $error("recall started on way %0d of set %0d, which is not valid", start_at, s2_set);

  release_only_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_now |-> s2_valid && s2_kind == KIND_DONE)
  else $error("tracker released outside a completion");

  victim_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("victim queue full");

endmodule
