// Drain rules of the remote filter, bound into rk_filter
`include "rk_defs.vh"

module rk_filter_walk_checker #(
    parameter ENTRIES = `RK_FILTER_ENTRIES,
    parameter RECALL_TRACKERS = `RK_RECALL_TRACKERS,
    parameter SET_W = $clog2(ENTRIES / `RK_FILTER_WAYS),
    parameter TAG_W = `RK_REGION_ADDR_W - SET_W,
    parameter TRACKER_W = `RK_RECALL_TAG_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_drain_valid,
    input logic                         s_drain_ready,
    input logic [`RK_REGION_ADDR_W-1:0] s_drain_first,
    input logic [  `RK_REGION_ADDR_W:0] s_drain_limit,
    input logic                         m_drain_done,
    input logic                         init_busy,
    input logic                         start_valid,
    input logic [        TRACKER_W-1:0] start_tracker,
    input logic                         release_valid,
    input logic [        TRACKER_W-1:0] release_tracker,
    input logic                         walk_result_valid,
    input logic [  `RK_FILTER_WAYS-1:0] walk_result_ways,
    input logic [            SET_W-1:0] walk_set,

    // Decide stage of the set pipeline
    input logic                                                             decide,
    input logic [                                                      2:0] decide_kind,
    input logic [                                                SET_W-1:0] decide_set,
    input logic [                                                      2:0] decide_way,
    input logic [`RK_FILTER_WAYS*(`RK_FILTER_STATE_W+TAG_W+`RK_MASK_W)-1:0] row,
    input logic [`RK_FILTER_WAYS*(`RK_FILTER_STATE_W+TAG_W+`RK_MASK_W)-1:0] new_row,
    input logic                                                             modifies,
    input logic                                                             start,
    input logic [                                                      2:0] start_at
);

  localparam WAYS = `RK_FILTER_WAYS;
  localparam SETS = ENTRIES / WAYS;
  localparam ENTRY_W = `RK_FILTER_STATE_W + TAG_W + `RK_MASK_W;
  localparam ROW_W = WAYS * ENTRY_W;
  localparam TAG_LSB = `RK_MASK_W;
  localparam STATE_LSB = `RK_MASK_W + TAG_W;
  localparam [2:0] KIND_DONE = 3'd0;
  localparam [2:0] KIND_WALK = 3'd3;

  // The specification's drain length: DRAIN_SLACK, STEP_CYCLES for every set
  // walked, and for every recall completed during the drain its latency and
  // two steps, plus one latency more. The latency runs from the snapshot to
  // the wake, the cycle after the completion decides. A drain taken while the
  // sets are cleared after reset starts its walk after the clear, so those
  // cycles are not counted.
  localparam STEP_CYCLES = 17;
  localparam DRAIN_SLACK = 4;

  function automatic logic [`RK_FILTER_STATE_W-1:0] state_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+TAG_LSB+:TAG_W];
  endfunction

  // Range of the running drain
  logic [`RK_REGION_ADDR_W-1:0] first_reg;
  logic [  `RK_REGION_ADDR_W:0] limit_reg;

  function automatic logic in_range(logic [TAG_W-1:0] tag, logic [SET_W-1:0] set);
    logic [`RK_REGION_ADDR_W:0] region;
    region   = {1'b0, tag, set};
    in_range = region >= {1'b0, first_reg} && region < limit_reg;
  endfunction

  // Every set as the pipeline last decided it
  logic [ROW_W-1:0] shadow_reg[SETS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        shadow_reg[set] <= '0;
      end
    end else if (decide && modifies) begin
      shadow_reg[decide_set] <= new_row;
    end
  end

  // Entries of the range held at the drain's start, until their recall
  // completes
  logic                         accept;
  logic                         pending_reg;
  logic   [           WAYS-1:0] owed_reg        [           SETS];
  int                           owed_count_reg;
  longint                       cycle_reg;
  longint                       accepted_reg;
  longint                       snapshot_reg    [RECALL_TRACKERS];
  longint                       longest_reg;
  longint                       completions_reg;
  longint                       walked_reg;
  longint                       clear_reg;
  logic                         completion;

  logic   [`RK_REGION_ADDR_W:0] span;

  assign accept = s_drain_valid && s_drain_ready;
  assign span = s_drain_limit - {1'b0, s_drain_first};
  assign completion = decide && decide_kind == KIND_DONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= 1'b0;
      owed_count_reg <= 0;
      cycle_reg      <= 0;
      for (int set = 0; set < SETS; set++) begin
        owed_reg[set] <= '0;
      end
    end else begin
      cycle_reg <= cycle_reg + 1;
      if (accept) begin
        pending_reg <= 1'b1;
      end else if (m_drain_done) begin
        pending_reg <= 1'b0;
      end

      if (accept) begin
        automatic int count = 0;
        for (int set = 0; set < SETS; set++) begin
          automatic logic [WAYS-1:0] owed = '0;
          for (int way = 0; way < WAYS; way++) begin
            if (state_of(
                    shadow_reg[set], way
                ) != `RK_FILTER_INVALID && in_range_of(
                    s_drain_first, s_drain_limit, tag_of(shadow_reg[set], way), set[SET_W-1:0]
                ) && !(completion && int'(decide_set) == set && int'(decide_way) == way)) begin
              owed[way] = 1'b1;
              count++;
            end
          end
          owed_reg[set] <= owed;
        end
        owed_count_reg <= count;
      end else begin
        if (completion && owed_reg[decide_set][decide_way]) begin
          owed_reg[decide_set][decide_way] <= 1'b0;
          owed_count_reg <= owed_count_reg - 1;
        end
      end
    end

    if (accept) begin
      first_reg <= s_drain_first;
      limit_reg <= s_drain_limit;
      accepted_reg <= cycle_reg;
      longest_reg <= 0;
      completions_reg <= 0;
      clear_reg <= longint'(init_busy);
      walked_reg     <= s_drain_limit <= {1'b0, s_drain_first} ? 0 :
          span >= SETS ? SETS : longint'(span);
    end else begin
      if (release_valid && cycle_reg + 1 - snapshot_reg[release_tracker] > longest_reg) begin
        longest_reg <= cycle_reg + 1 - snapshot_reg[release_tracker];
      end
      completions_reg <= completions_reg + longint'(release_valid);
      clear_reg       <= clear_reg + longint'(init_busy);
    end

    if (start_valid) begin
      snapshot_reg[start_tracker] <= cycle_reg;
    end
  end

  function automatic logic in_range_of(logic [`RK_REGION_ADDR_W-1:0] first,
                                       logic [`RK_REGION_ADDR_W:0] limit, logic [TAG_W-1:0] tag,
                                       logic [SET_W-1:0] set);
    logic [`RK_REGION_ADDR_W:0] region;
    region = {1'b0, tag, set};
    in_range_of = region >= {1'b0, first} && region < limit;
  endfunction

  // Drain length against the bound
  longint bound;
  longint length;

  always_comb begin
    bound  = DRAIN_SLACK + STEP_CYCLES * walked_reg +
        completions_reg * (longest_reg + 2 * STEP_CYCLES) + longest_reg;
    length = cycle_reg - accepted_reg - clear_reg;
  end

  // Walk leaves a set with every owed entry recalling
  logic owed_not_recalling;

  always_comb begin
    owed_not_recalling = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (owed_reg[walk_set][way] && state_of(
              shadow_reg[walk_set], way
          ) != `RK_FILTER_RECALLING) begin
        owed_not_recalling = 1'b1;
      end
    end
  end

  done_for_drain :
  assert property (@(posedge clk) disable iff (!rst_n) m_drain_done |-> pending_reg)
  else $error("drain done without a drain");

  drain_taken_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !pending_reg || m_drain_done)
  else $error("drain taken while one runs");

  drain_recalls_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_drain_done |-> owed_count_reg == 0)
  else $error("drain done with %0d entries of its range not recalled", owed_count_reg);

  walk_leaves_recalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_result_valid && walk_result_ways == '0 |-> !owed_not_recalling)
  else $error("drain left set %0d with an entry of its range not recalling", walk_set);

  walk_recalls_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && decide_kind == KIND_WALK && start |-> in_range(
      tag_of(row, int'(start_at)), decide_set
  ))
  else $error("drain recalled way %0d of set %0d outside its range", start_at, decide_set);

  drain_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_drain_done && pending_reg |-> length <= bound)
  else $error("drain took %0d cycles, bound %0d", length, bound);

endmodule
