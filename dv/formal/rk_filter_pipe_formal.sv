// Set pipeline of the remote filter, proved on one set and one region that
// the solver picks
`include "rk_defs.vh"

module rk_filter_pipe_formal #(
    parameter ENTRIES = 16,
    parameter TAG_W   = 4,
    parameter SET_W   = $clog2(ENTRIES / `RK_FILTER_WAYS)
) (
    input logic clk,
    input logic rst_n,
    input logic trusted,

    input logic                          s_lookup_valid,
    input logic [   `RK_LINE_ADDR_W-1:0] s_lookup_line,
    input logic [   `RK_LOOKUP_ID_W-1:0] s_lookup_id,
    input logic                          s_hop_valid,
    input logic [`RK_HOST_TRACKER_W-1:0] s_hop_tracker,
    input logic [   `RK_LINE_ADDR_W-1:0] s_hop_line,
    input logic                          s_hop_write,
    input logic                          done_offer,
    input logic [             SET_W-1:0] done_choice,
    input logic                          done_pending,
    input logic                          tracker_free,
    input logic [  `RK_RECALL_TAG_W-1:0] tracker_free_index,
    input logic                          s_walk_valid,
    input logic [             SET_W-1:0] s_walk_set,
    input logic [               TAG_W:0] s_walk_low,
    input logic [             TAG_W+1:0] s_walk_high,
    input logic [   `RK_FILTER_WAYS-1:0] s_walk_ways,

    // The set, region and line followed
    input logic [SET_W-1:0] watched_set,
    input logic [TAG_W-1:0] watched_tag,
    input logic [      2:0] watched_line
);

  localparam WAYS = `RK_FILTER_WAYS;
  localparam SETS = ENTRIES / WAYS;
  localparam TRACKER_W = `RK_RECALL_TAG_W;
  localparam ENTRY_W = `RK_FILTER_STATE_W + TAG_W + `RK_MASK_W;
  localparam ROW_W = WAYS * ENTRY_W;
  localparam TAG_LSB = `RK_MASK_W;
  localparam STATE_LSB = `RK_MASK_W + TAG_W;
  localparam [2:0] KIND_DONE = 3'd0;
  localparam [2:0] KIND_HOST = 3'd1;
  localparam [2:0] KIND_LOOKUP = 3'd4;

  logic                          s_lookup_ready;
  logic                          m_lookup_valid;
  logic [   `RK_LOOKUP_ID_W-1:0] m_lookup_id;
  logic                          m_lookup_host_held;
  logic                          s_hop_ready;
  logic                          m_hop_valid;
  logic [`RK_HOST_TRACKER_W-1:0] m_hop_tracker;
  logic [  `RK_HOP_RESULT_W-1:0] m_hop_result;
  logic                          s_done_valid;
  logic                          s_done_ready;
  logic [         TRACKER_W-1:0] s_done_tracker;
  logic [             SET_W-1:0] s_done_set;
  logic [                   2:0] s_done_way;
  logic                          claim_valid;
  logic [         TRACKER_W-1:0] claim_tracker;
  logic                          release_valid;
  logic                          s_walk_ready;

  rk_filter_pipe #(
      .ENTRIES  (ENTRIES),
      .SET_W    (SET_W),
      .TAG_W    (TAG_W),
      .TRACKER_W(TRACKER_W)
  ) u_pipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .trusted           (trusted),
      .s_lookup_valid    (s_lookup_valid),
      .s_lookup_ready    (s_lookup_ready),
      .s_lookup_line     (s_lookup_line),
      .s_lookup_id       (s_lookup_id),
      .m_lookup_valid    (m_lookup_valid),
      .m_lookup_id       (m_lookup_id),
      .m_lookup_host_held(m_lookup_host_held),
      .s_hop_valid       (s_hop_valid),
      .s_hop_ready       (s_hop_ready),
      .s_hop_tracker     (s_hop_tracker),
      .s_hop_line        (s_hop_line),
      .s_hop_write       (s_hop_write),
      .m_hop_valid       (m_hop_valid),
      .m_hop_tracker     (m_hop_tracker),
      .m_hop_result      (m_hop_result),
      .m_wake_valid      (),
      .m_wake_set        (),
      .s_done_valid      (s_done_valid),
      .s_done_ready      (s_done_ready),
      .s_done_tracker    (s_done_tracker),
      .s_done_set        (s_done_set),
      .s_done_way        (s_done_way),
      .done_pending      (done_pending),
      .tracker_free      (tracker_free),
      .tracker_free_index(tracker_free_index),
      .claim_valid       (claim_valid),
      .claim_tracker     (claim_tracker),
      .release_valid     (release_valid),
      .release_tracker   (),
      .start_valid       (),
      .start_tracker     (),
      .start_set         (),
      .start_way         (),
      .start_region      (),
      .start_mask        (),
      .s_walk_valid      (s_walk_valid),
      .s_walk_ready      (s_walk_ready),
      .s_walk_set        (s_walk_set),
      .s_walk_low        (s_walk_low),
      .s_walk_high       (s_walk_high),
      .s_walk_ways       (s_walk_ways),
      .walk_result_valid (),
      .walk_result_ways  (),
      .inserted          (),
      .freed             (),
      .stat_victim_wait  (),
      .stat_parked       (),
      .init_busy         ()
  );

  // Reset in the first cycle, and the followed set, region and line fixed
  logic             started_reg = 1'b0;
  logic [SET_W-1:0] watched_set_reg;
  logic [TAG_W-1:0] watched_tag_reg;
  logic [      2:0] watched_line_reg;

  always_ff @(posedge clk) begin
    started_reg      <= 1'b1;
    watched_set_reg  <= watched_set;
    watched_tag_reg  <= watched_tag;
    watched_line_reg <= watched_line;
  end

  always_comb begin
    if (!started_reg) begin
      assume (!rst_n);
    end else begin
      assume (watched_set == watched_set_reg);
      assume (watched_tag == watched_tag_reg);
      assume (watched_line == watched_line_reg);
    end
  end

  // Recall trackers, one recall per set at most: a completion is offered
  // only for a set whose recall was claimed and has not completed
  localparam RECALL_IDLE = 2'd0;
  localparam RECALL_OUT = 2'd1;
  localparam RECALL_COMPLETING = 2'd2;

  logic [          1:0] recall_state_reg  [SETS];
  logic [          2:0] recall_way_reg    [SETS];
  logic [TRACKER_W-1:0] recall_tracker_reg[SETS];

  assign s_done_valid = done_offer && recall_state_reg[done_choice] == RECALL_OUT;
  assign s_done_set = done_choice;
  assign s_done_way = recall_way_reg[done_choice];
  assign s_done_tracker = recall_tracker_reg[done_choice];

  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      if (!rst_n) begin
        recall_state_reg[set] <= RECALL_IDLE;
      end else if (claim_valid && u_pipe.s2_set_reg == set) begin
        recall_state_reg[set]   <= RECALL_OUT;
        recall_way_reg[set]     <= u_pipe.start_at;
        recall_tracker_reg[set] <= claim_tracker;
      end else if (s_done_valid && s_done_ready && s_done_set == set) begin
        recall_state_reg[set] <= RECALL_COMPLETING;
      end else if (release_valid && u_pipe.s2_set_reg == set) begin
        recall_state_reg[set] <= RECALL_IDLE;
      end
    end
  end

  logic checking;

  assign checking = started_reg && rst_n;

  // Lookup and host operation answers, four cycles after they are taken
  logic [                   3:0] lookup_taken_reg;
  logic [   `RK_LOOKUP_ID_W-1:0] lookup_id_reg    [4];
  logic [                   3:0] hop_taken_reg;
  logic [`RK_HOST_TRACKER_W-1:0] hop_tracker_reg  [4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_taken_reg <= '0;
      hop_taken_reg    <= '0;
    end else begin
      lookup_taken_reg <= {lookup_taken_reg[2:0], s_lookup_valid && s_lookup_ready};
      hop_taken_reg    <= {hop_taken_reg[2:0], s_hop_valid && s_hop_ready};
    end
    lookup_id_reg[0]   <= s_lookup_id;
    lookup_id_reg[1]   <= lookup_id_reg[0];
    lookup_id_reg[2]   <= lookup_id_reg[1];
    lookup_id_reg[3]   <= lookup_id_reg[2];
    hop_tracker_reg[0] <= s_hop_tracker;
    hop_tracker_reg[1] <= hop_tracker_reg[0];
    hop_tracker_reg[2] <= hop_tracker_reg[1];
    hop_tracker_reg[3] <= hop_tracker_reg[2];
  end

`ifdef ORDER
  always_comb begin
    if (checking) begin
      lookup_answered : assert (m_lookup_valid == lookup_taken_reg[3]);
      lookup_in_order : assert (!m_lookup_valid || m_lookup_id == lookup_id_reg[3]);
      hop_answered : assert (m_hop_valid == hop_taken_reg[3]);
      hop_in_order : assert (!m_hop_valid || m_hop_tracker == hop_tracker_reg[3]);
    end
  end
`endif

  // Entry fields
  function automatic logic [`RK_FILTER_STATE_W-1:0] state_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+TAG_LSB+:TAG_W];
  endfunction

  function automatic logic [`RK_MASK_W-1:0] present_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+:`RK_MASK_W];
  endfunction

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

  // The watched set as the pipeline last decided it
  logic [ROW_W-1:0] shadow_reg;
  logic             decide_watched;

  assign decide_watched = u_pipe.s2_valid_reg && u_pipe.s2_set_reg == watched_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= '0;
    end else if (decide_watched && u_pipe.modifies) begin
      shadow_reg <= u_pipe.new_row;
    end
  end

  // Rows of the watched set: duplicates, recalls and the watched line
  logic [ WAYS-1:0] shadow_in_use;
  logic [TAG_W-1:0] shadow_tag        [WAYS];
  logic             shadow_duplicate;
  logic             shadow_bad_entry;
  int               shadow_recalling;
  logic [      2:0] shadow_recall_way;
  logic             shadow_has_line;

  assign shadow_has_line = has_line(shadow_reg, watched_tag, watched_line);

  always_comb begin
    shadow_duplicate  = 1'b0;
    shadow_bad_entry  = 1'b0;
    shadow_recalling  = 0;
    shadow_recall_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      shadow_in_use[way] = state_of(shadow_reg, way) != `RK_FILTER_INVALID;
      shadow_tag[way]    = tag_of(shadow_reg, way);
    end
    for (int way = 0; way < WAYS; way++) begin
      if (state_of(shadow_reg, way) == `RK_FILTER_RECALLING) begin
        shadow_recalling++;
        shadow_recall_way = way[2:0];
      end
      if (state_of(shadow_reg, way) == 2'd3) begin
        shadow_bad_entry = 1'b1;
      end
      if (shadow_in_use[way] && present_of(shadow_reg, way) == '0) begin
        shadow_bad_entry = 1'b1;
      end
      for (int other = way + 1; other < WAYS; other++) begin
        if (shadow_in_use[way] && shadow_in_use[other] && shadow_tag[way] == shadow_tag[other]) begin
          shadow_duplicate = 1'b1;
        end
      end
    end
  end

  // Set RAM state of the watched set: cleared after reset, then the shadow
  // unless a write-back of the set is decided or on the port. A clear is on
  // the port one cycle after its set was counted.
  logic clearing_watched;
  logic cleared;
  logic decided_watched;
  logic writing_watched;
  logic write_back_watched;

  assign clearing_watched = u_pipe.g_port[0].we_reg && !u_pipe.port_write_reg &&
      u_pipe.g_port[0].addr_reg == watched_set;
  assign cleared = (!u_pipe.init_reg || watched_set < u_pipe.init_set_reg) && !clearing_watched;
  assign decided_watched = u_pipe.s3_modifies_reg && u_pipe.s3_set_reg == watched_set;
  assign writing_watched = u_pipe.port_write_reg && u_pipe.port_set_reg == watched_set;
  assign write_back_watched = decided_watched || writing_watched;

`ifndef ORDER
  always_comb begin
    if (checking) begin
      ram_holds_shadow :
      assert (!cleared || write_back_watched ||
              u_pipe.u_sets.g_flop.memory[watched_set] == shadow_reg);
      write_back_holds_shadow :
      assert (decided_watched ? u_pipe.s3_row_reg == shadow_reg :
              !writing_watched || u_pipe.port_row_reg == shadow_reg);
      newest_row_at_decide :
      assert (!(decide_watched && !u_pipe.s2_held_reg) || u_pipe.row == shadow_reg);
      one_region_per_set : assert (!shadow_duplicate);
      legal_entries : assert (!shadow_bad_entry);
      one_recall_per_set : assert (shadow_recalling <= 1);
      recall_tracked :
      assert ((recall_state_reg[watched_set] != RECALL_IDLE) == (shadow_recalling != 0));
      recall_way_tracked :
      assert (recall_state_reg[watched_set] == RECALL_IDLE ||
              recall_way_reg[watched_set] == shadow_recall_way);
    end
  end
`endif

`ifdef INSERT
  // A granted read of the watched line, until the recall of its region ends
  logic             decide_line;
  logic [TAG_W-1:0] completed_tag;
  logic             granted_reg;

  assign completed_tag = tag_of(u_pipe.row, u_pipe.s2_way_reg);

  assign decide_line = decide_watched && u_pipe.s2_tag_reg == watched_tag &&
      u_pipe.s2_line_reg == watched_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_reg <= 1'b0;
    end else if (decide_line && u_pipe.s2_kind_reg == KIND_HOST && !u_pipe.s2_write_reg &&
                 u_pipe.result == `RK_HOP_GRANTED) begin
      granted_reg <= 1'b1;
    end else if (decide_watched && u_pipe.s2_kind_reg == KIND_DONE && completed_tag == watched_tag) begin
      granted_reg <= 1'b0;
    end
  end

  // Row rules at decide that keep the line in the set
  logic [WAYS-1:0] row_kept;
  logic            row_entry_lost;
  logic            new_row_has_line;

  assign new_row_has_line = has_line(u_pipe.new_row, u_pipe.s2_tag_reg, u_pipe.s2_line_reg);

  always_comb begin
    row_entry_lost = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      row_kept[way] = entry_kept(u_pipe.row, u_pipe.new_row, way);
      if (!(u_pipe.s2_kind_reg == KIND_DONE && u_pipe.s2_way_reg == way) && !row_kept[way]) begin
        row_entry_lost = 1'b1;
      end
    end
  end

  logic lookup_held_due_reg;

  always_ff @(posedge clk) begin
    lookup_held_due_reg <= rst_n && decide_line && u_pipe.s2_kind_reg == KIND_LOOKUP && granted_reg;
  end

  always_comb begin
    if (checking) begin
      grant_recorded :
      assert (!(decide_watched && u_pipe.s2_kind_reg == KIND_HOST && !u_pipe.s2_write_reg &&
                u_pipe.result == `RK_HOP_GRANTED) || new_row_has_line);
      entries_kept : assert (!(decide_watched && !u_pipe.s2_held_reg) || !row_entry_lost);
      grant_kept : assert (!granted_reg || shadow_has_line);
      lookup_held : assert (!lookup_held_due_reg || m_lookup_host_held);
    end
  end
`endif

`ifdef COVER
  // Reachable cases of the watched set
  always_comb begin
    if (checking) begin
      row_from_write_back : cover (decide_watched && u_pipe.use_s3);
      row_from_port : cover (decide_watched && u_pipe.use_port && !u_pipe.use_s3);
      row_from_previous_write_back : cover (decide_watched && u_pipe.use_written && !u_pipe.use_s3);
      recall_started : cover (decide_watched && u_pipe.start);
      recall_completed : cover (decide_watched && u_pipe.release_now);
    end
  end
`endif

endmodule
