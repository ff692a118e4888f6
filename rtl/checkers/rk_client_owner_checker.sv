// Client line ownership rules, bound into rk_client
`include "rk_defs.vh"

module rk_client_owner_checker #(
    parameter ENTRIES = `RK_CLIENT_MSHRS
) (
    input logic clk,
    input logic rst_n,

    // Stage 2 view of one line
    input logic                         s2_lookup,
    input logic                         s2_hit,
    input logic [                 19:0] s2_entry,
    input logic                         s2_snoop,
    input logic                         s2_snoop_invalid,
    input logic                         mshr_match_any,
    input logic                         wb_match_any,
    input logic [       `RK_MASK_W-1:0] wb_match_dirty,
    input logic                         mshr_alloc,
    input logic                         fresh_alloc,
    input logic                         wb_alloc,
    input logic [  `RK_LINE_ADDR_W-1:0] wb_alloc_line,
    input logic [       `RK_MASK_W-1:0] wb_alloc_dirty,
    input logic                         snoop_update,
    input logic                         snoop_update_invalid,
    input logic                         s2_behind_snoop,
    input logic [          ENTRIES-1:0] mshr_front,
    input logic                         complete_read,
    input logic [`RK_CLIENT_MSHR_W-1:0] complete_index,
    input logic                         state_write,
    input logic [                 19:0] state_write_entry,

    // Stage 3 response
    input logic                    crsp_push,
    input logic [`RK_FAB_OP_W-1:0] crsp_op,
    input logic [ `RK_MOESI_W-1:0] crsp_state,
    input logic                    crsp_data,
    input logic                    sdat_push,
    input logic [  `RK_MASK_W-1:0] sdat_mask,

    // Fill lanes
    input logic [                  1:0] lane_valid,
    input logic [`RK_CLIENT_MSHR_W-1:0] lane_index[0:1],
    input logic [                  3:0] lane_banks[0:1],

    // Miss entries
    input logic [        ENTRIES-1:0] mshr_valid,
    input logic [        ENTRIES-1:0] mshr_parked,
    input logic [`RK_LINE_ADDR_W-1:0] mshr_lines     [0:ENTRIES-1],
    input logic [     `RK_MASK_W-1:0] mshr_held_valid[0:ENTRIES-1],
    input logic [     `RK_MASK_W-1:0] mshr_held_dirty[0:ENTRIES-1],
    input logic [     `RK_MASK_W-1:0] mshr_written   [0:ENTRIES-1],
    input logic [    `RK_MOESI_W-1:0] mshr_comp_state[0:ENTRIES-1]
);

  // State entry fields
  localparam STATE_HI = 18;
  localparam STATE_LO = 16;
  localparam VALID_HI = 15;
  localparam VALID_LO = 8;
  localparam DIRTY_HI = 7;
  localparam DIRTY_LO = 0;

  logic [`RK_MOESI_W-1:0] state;
  logic [ `RK_MASK_W-1:0] dirty;
  logic                   present;
  logic [    ENTRIES-1:0] victim_in_miss;
  logic [    ENTRIES-1:0] valid_and_written;

  assign state   = s2_entry[STATE_HI:STATE_LO];
  assign dirty   = s2_entry[VALID_HI:VALID_LO] & s2_entry[DIRTY_HI:DIRTY_LO];
  assign present = s2_hit && (state != `RK_MOESI_I);

  // The entry's top bit plays no part in ownership
  logic unused_ok;
  assign unused_ok = &{1'b0, s2_entry[19]};

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      victim_in_miss[entry] = mshr_valid[entry] && !mshr_parked[entry] &&
          (mshr_lines[entry] == wb_alloc_line);
      valid_and_written[entry] = mshr_valid[entry] && !mshr_parked[entry] &&
          ((mshr_held_valid[entry] & mshr_written[entry]) != '0);
    end
  end

  // One owner of a line's dirty sectors: the cache, a miss entry or the
  // writeback buffer. The front miss entry of a line, the one not chained
  // behind another, holds the cache's own copy, so it is no second owner.
  // Entries behind it take the copy when it retires.
  logic [`RK_MASK_W-1:0] cache_valid;
  logic [`RK_MASK_W-1:0] cache_dirty;
  logic [`RK_MASK_W-1:0] held_valid;
  logic [`RK_MASK_W-1:0] held_dirty;
  logic [`RK_MASK_W-1:0] filled;
  logic                  miss_seen;

  assign cache_valid = present ? s2_entry[VALID_HI:VALID_LO] : '0;
  assign cache_dirty = present ? dirty : '0;

  always_comb begin
    held_valid = '0;
    held_dirty = '0;
    filled     = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (mshr_front[entry]) begin
        held_valid = held_valid | mshr_held_valid[entry];
        held_dirty = held_dirty | (mshr_held_valid[entry] & mshr_held_dirty[entry]);
        filled     = filled | mshr_written[entry];
      end
    end
  end

  // A read right behind a snoop of its set decides on the state from before
  // the snoop, which the miss entries have already left
  assign miss_seen = s2_lookup && mshr_match_any && !s2_behind_snoop;

  logic [`RK_MOESI_W-1:0] written_state;
  assign written_state = state_write_entry[STATE_HI:STATE_LO];

  one_front_entry :
  assert property (@(posedge clk) disable iff (!rst_n) miss_seen |-> $onehot(mshr_front))
  else $error("line with a miss in flight has front entries %b", $sampled(mshr_front));

  present_not_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) s2_lookup && present |-> !wb_match_any)
  else $error("line both present in the cache and in the writeback buffer");

  miss_holds_cache_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_seen |-> (held_valid == cache_valid) && (held_dirty == cache_dirty))
  else $error("front miss entry holds %b dirty %b", $sampled(held_valid), $sampled(held_dirty));

  // No sector of a line both valid and filled by its miss, nor written by a
  // fill lane
  logic [1:0] lane_over_valid;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_over_valid[lane] = lane_valid[lane] &&
          ((lane_banks[lane] & mshr_held_valid[lane_index[lane]][lane*4+:4]) != '0);
    end
  end

  fill_skips_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lane_over_valid == '0)
  else $error("fill lanes %b write sectors their line holds valid", $sampled(lane_over_valid));

  valid_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n) miss_seen |-> (cache_valid & filled) == '0)
  else $error("sectors %b valid in the cache and filled by the miss", cache_valid & filled);

  // A read's fill lands in the state that the home gave, but E over dirty
  // sectors we held stays M, as the home never saw our silent upgrade
  logic [`RK_MOESI_W-1:0] home_state;
  logic [`RK_MOESI_W-1:0] fill_state;
  logic [ `RK_MASK_W-1:0] written_dirty;

  assign home_state = mshr_comp_state[complete_index];
  assign written_dirty = state_write_entry[VALID_HI:VALID_LO] & state_write_entry[DIRTY_HI:DIRTY_LO];
  assign fill_state = ((home_state == `RK_MOESI_E) && (written_dirty != '0)) ? `RK_MOESI_M :
      home_state;

  fill_keeps_home_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete_read |-> state_write && (written_state == fill_state))
  else $error("read completion wrote state %0d", written_state);

  // Dirty sectors need an owner, or a SnpShared hands them over for good
  dirty_line_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_write && (written_state != `RK_MOESI_I) && (written_dirty != '0) |->
      (written_state == `RK_MOESI_M) || (written_state == `RK_MOESI_O))
  else $error("state %0d written with dirty sectors %b", written_state, written_dirty);

  dirty_not_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_lookup && present && (dirty != '0) |-> !wb_match_any)
  else $error("dirty line both in the cache and the writeback buffer");

  miss_not_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc |-> !wb_match_any)
  else $error("miss entry opened for a line in the writeback buffer");

  // A dirty victim leaves its way in I, still busy for the miss that took it
  logic [19:0] victim_entry;
  assign victim_entry = {1'b1, `RK_MOESI_I, {(2 * `RK_MASK_W) {1'b0}}};

  victim_leaves_cache :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_alloc |-> state_write && (state_write_entry == victim_entry))
  else $error("victim %h moved to the writeback buffer and left in its way", wb_alloc_line);

  // A new miss that takes a valid way moves its dirty sectors to the buffer,
  // all of them, and a clean victim is dropped
  logic victim_valid;
  assign victim_valid = s2_lookup && fresh_alloc && !s2_hit && (state != `RK_MOESI_I);

  dirty_victim_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_valid && (dirty != '0) |-> wb_alloc && (wb_alloc_dirty == dirty))
  else $error("dirty victim %b left without its writeback", dirty);

  clean_victim_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) wb_alloc |-> victim_valid && (dirty != '0))
  else $error("writeback buffer entry for a clean or missing victim");

  victim_not_in_miss :
  assert property (@(posedge clk) disable iff (!rst_n) wb_alloc |-> victim_in_miss == '0)
  else $error("victim %h moved to the writeback buffer with a miss in flight", wb_alloc_line);

  // No sector of a miss entry's line both held valid and written by its fill
  held_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n) valid_and_written == '0)
  else $error("sector held valid and written by a fill: entries %b", valid_and_written);

  // Snoop of a line with a miss in flight, answered as specified
  logic                   expect_reg;
  logic [`RK_MOESI_W-1:0] expect_state_reg;
  logic                   expect_data_reg;
  logic [`RK_MOESI_W-1:0] state_after;

  always_comb begin
    if (!present || s2_snoop_invalid) begin
      state_after = `RK_MOESI_I;
    end else if (state == `RK_MOESI_M) begin
      state_after = `RK_MOESI_O;
    end else if (state == `RK_MOESI_E) begin
      state_after = `RK_MOESI_S;
    end else begin
      state_after = state;
    end
  end

  // Snoop that finds the line only in the writeback buffer
  logic                  buffer_expect_reg;
  logic [`RK_MASK_W-1:0] buffer_dirty_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_reg        <= 1'b0;
      buffer_expect_reg <= 1'b0;
    end else begin
      expect_reg        <= s2_snoop && mshr_match_any;
      buffer_expect_reg <= s2_snoop && !present && wb_match_any;
    end
    expect_state_reg <= state_after;
    expect_data_reg  <= present && (dirty != '0);
    buffer_dirty_reg <= wb_match_dirty;
  end

  snoop_on_miss_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_snoop && mshr_match_any |-> snoop_update && (snoop_update_invalid == s2_snoop_invalid))
  else $error("snoop of a line with a miss in flight left the miss entries alone");

  snoop_on_miss_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_reg |-> crsp_push && (crsp_op == `RK_FAB_SNP_RESP) &&
      (crsp_state == expect_state_reg) && (crsp_data == expect_data_reg))
  else $error("snoop of a line with a miss in flight answered %0d, data %b", crsp_state, crsp_data);

  // Every snoop of a line, answered from the cache entry and the writeback
  // buffer as the snoop table gives
  logic snoop_reg;
  logic snoop_data_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_reg <= 1'b0;
    end else begin
      snoop_reg <= s2_snoop;
    end
    snoop_data_reg <= (present && (dirty != '0)) || wb_match_any;
  end

  snoop_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_reg |-> crsp_push && (crsp_op == `RK_FAB_SNP_RESP) &&
      (crsp_state == expect_state_reg) && (crsp_data == snoop_data_reg))
  else $error("snoop answered %0d, data %b", $sampled(crsp_state), $sampled(crsp_data));

  snoop_on_buffer_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_expect_reg |-> crsp_push && (crsp_op == `RK_FAB_SNP_RESP) &&
      (crsp_state == `RK_MOESI_I) && crsp_data && sdat_push && (sdat_mask == buffer_dirty_reg))
  else
    $error("snoop of a line in the writeback buffer answered %0d, data %b", crsp_state, crsp_data);

endmodule
