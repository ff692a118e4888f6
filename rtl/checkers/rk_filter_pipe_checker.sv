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
    input logic [TAG_W-1:0] s2_tag,
    input logic [      2:0] s2_line,
    input logic [      2:0] s2_way,
    input logic             s2_held,
    input logic             s2_write,
    input logic [      1:0] result,
    input logic [ROW_W-1:0] row,
    input logic [ROW_W-1:0] new_row,
    input logic             modifies,
    input logic             start,
    input logic [      2:0] start_at,
    input logic             release_now,
    input logic             push_valid,
    input logic             push_ready,
    input logic             lookup_valid,
    input logic             lookup_held,
    input logic             s3_modifies,
    input logic [SET_W-1:0] s3_set,
    input logic [ROW_W-1:0] s3_row,
    input logic             port_write,
    input logic [SET_W-1:0] port_set,
    input logic [ROW_W-1:0] port_row
);

  localparam WAYS = `RK_FILTER_WAYS;
  localparam TAG_LSB = `RK_MASK_W;
  localparam STATE_LSB = `RK_MASK_W + TAG_W;
  localparam [2:0] KIND_DONE = 3'd0;
  localparam [2:0] KIND_HOST = 3'd1;
  localparam [2:0] KIND_LOOKUP = 3'd4;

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

  // Line held by a valid or recalling entry of a row
  function automatic logic has_line(logic [ROW_W-1:0] bits, logic [TAG_W-1:0] tag,
                                    logic [2:0] line);
    has_line = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (state_of(bits, way) != `RK_FILTER_INVALID && tag_of(bits, way) == tag) begin
        has_line = has_line | present_of(bits, way) [line];
      end
    end
  endfunction

  // An entry keeps its tag and lines, and a recall stays until it completes
  function automatic logic entry_kept(logic [ROW_W-1:0] earlier, logic [ROW_W-1:0] later, int way);
    logic [`RK_FILTER_STATE_W-1:0] old_state;
    logic [`RK_FILTER_STATE_W-1:0] new_state;
    old_state = state_of(earlier, way);
    new_state = state_of(later, way);
    entry_kept = old_state == `RK_FILTER_INVALID ||
        (new_state != `RK_FILTER_INVALID && tag_of(later, way) == tag_of(earlier, way) &&
         (present_of(earlier, way) & ~present_of(later, way)) == '0 &&
         (old_state != `RK_FILTER_RECALLING || new_state == `RK_FILTER_RECALLING));
  endfunction

  logic row_has_line;
  logic new_row_has_line;
  logic row_entry_lost;

  assign row_has_line = has_line(row, s2_tag, s2_line);
  assign new_row_has_line = has_line(new_row, s2_tag, s2_line);

  always_comb begin
    row_entry_lost = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (!(s2_kind == KIND_DONE && int'(s2_way) == way) && !entry_kept(row, new_row, way)) begin
        row_entry_lost = 1'b1;
      end
    end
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

  // Rows on their way to the set RAM are the sets as last decided. A row on
  // the port is stale when stage 3 holds a newer decision of its set.
  logic s3_row_fresh;
  logic port_row_fresh;

  assign s3_row_fresh = !s3_modifies || s3_row == shadow_reg[s3_set];
  assign port_row_fresh = !port_write || (s3_modifies && s3_set == port_set) ||
      port_row == shadow_reg[port_set];

  write_back_holds_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) s3_row_fresh && port_row_fresh)
  else
    $error(
        "row written back other than the last decision: stage 3 set %0d %b, port set %0d %b",
        $sampled(
            s3_set
        ),
        $sampled(
            s3_row_fresh
        ),
        $sampled(
            port_set
        ),
        $sampled(
            port_row_fresh
        )
    );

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

  // With the newest row at decide, these keep a granted line in its set
  // until the recall of its entry completes
  grant_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_kind == KIND_HOST && !s2_write && result == `RK_HOP_GRANTED |->
      new_row_has_line)
  else $error("granted line %0d of set %0d missing from the new row", s2_line, s2_set);

  entries_kept :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && !s2_held |-> !row_entry_lost)
  else $error("set %0d lost an entry outside a recall completion", s2_set);

  lookup_held_when_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s2_valid && s2_kind == KIND_LOOKUP && row_has_line |=> lookup_valid && lookup_held)
  else $error("lookup of a present line in set %0d answered not held", $past(s2_set));

  // Recall trackers by set, as the decisions claim and release them
  logic [ SETS-1:0] recall_busy_reg;
  logic [      2:0] recall_way_reg  [SETS];
  logic             decided_reg;
  logic [SET_W-1:0] decided_set_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recall_busy_reg <= '0;
    end else if (s2_valid && start) begin
      recall_busy_reg[s2_set] <= 1'b1;
      recall_way_reg[s2_set]  <= start_at;
    end else if (s2_valid && release_now) begin
      recall_busy_reg[s2_set] <= 1'b0;
    end
    decided_reg     <= rst_n && s2_valid;
    decided_set_reg <= s2_set;
  end

  // Recalling entries of the set decided last
  logic [ROW_W-1:0] decided_row;
  int               decided_recalling;
  logic [      2:0] decided_recall_way;

  assign decided_row = shadow_reg[decided_set_reg];

  always_comb begin
    decided_recalling  = 0;
    decided_recall_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (state_of(decided_row, way) == `RK_FILTER_RECALLING) begin
        decided_recalling++;
        decided_recall_way = way[2:0];
      end
    end
  end

  recall_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided_reg |-> recall_busy_reg[decided_set_reg] == (decided_recalling != 0))
  else
    $error(
        "set %0d has %0d recalling entries, recall tracker busy %b",
        $sampled(
            decided_set_reg
        ),
        $sampled(
            decided_recalling
        ),
        $sampled(
            recall_busy_reg[decided_set_reg]
        )
    );

  recall_way_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided_reg && recall_busy_reg[decided_set_reg] |->
      recall_way_reg[decided_set_reg] == decided_recall_way)
  else
    $error(
        "set %0d recalls way %0d, its tracker way %0d",
        $sampled(
            decided_set_reg
        ),
        $sampled(
            decided_recall_way
        ),
        $sampled(
            recall_way_reg[decided_set_reg]
        )
    );

  // Lines granted to a host read, by the way that holds their region, until
  // the recall of that way completes
  logic [`RK_MASK_W-1:0] granted_reg    [SETS][WAYS];
  logic [     TAG_W-1:0] granted_tag_reg[SETS][WAYS];
  logic                  grant_now;
  logic [           2:0] grant_way;

  assign grant_now = s2_valid && s2_kind == KIND_HOST && !s2_write && result == `RK_HOP_GRANTED;

  always_comb begin
    grant_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (state_of(new_row, way) != `RK_FILTER_INVALID && tag_of(new_row, way) == s2_tag) begin
        grant_way = way[2:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          granted_reg[set][way] <= '0;
        end
      end
    end else if (grant_now) begin
      granted_reg[s2_set][grant_way] <= (granted_tag_reg[s2_set][grant_way] == s2_tag ?
          granted_reg[s2_set][grant_way] : '0) | (`RK_MASK_W'(1) << s2_line);
      granted_tag_reg[s2_set][grant_way] <= s2_tag;
    end else if (s2_valid && s2_kind == KIND_DONE) begin
      granted_reg[s2_set][s2_way] <= '0;
    end
  end

  logic grant_lost;

  always_comb begin
    grant_lost = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      for (int line = 0; line < `RK_MASK_W; line++) begin
        if (granted_reg[decided_set_reg][way][line] && !has_line(
                decided_row, granted_tag_reg[decided_set_reg][way], line[2:0]
            )) begin
          grant_lost = 1'b1;
        end
      end
    end
  end

  grant_kept :
  assert property (@(posedge clk) disable iff (!rst_n) decided_reg |-> !grant_lost)
  else
    $error(
        "set %0d lost a line granted to a host read before its recall", $sampled(decided_set_reg)
    );

  victim_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("victim queue full");

endmodule
