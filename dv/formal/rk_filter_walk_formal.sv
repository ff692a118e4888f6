// Drain walk of the remote filter with its set pipeline and recall trackers,
// proved on one drain range and one region that the solver picks
`include "rk_defs.vh"

module rk_filter_walk_formal #(
    parameter ENTRIES   = 32,
    parameter TAG_W     = 3,
    parameter TRACKERS  = 2,
    parameter TRACKER_W = 1,
    parameter HOP_GAP   = 10,
    parameter SET_W     = $clog2(ENTRIES / `RK_FILTER_WAYS)
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_hop_valid,
    input logic [SET_W+TAG_W+2:0] hop_line,
    input logic                   s_hop_write,
    input logic                   s_drain_valid,
    input logic [   TRACKERS-1:0] s_recall_blocked,
    input logic                   m_recall_ready,
    input logic                   s_recall_ack_valid,
    input logic [  TRACKER_W-1:0] ack_tracker,

    // The drain range and the region followed
    input logic [SET_W+TAG_W-1:0] range_first,
    input logic [  SET_W+TAG_W:0] range_limit,
    input logic [      SET_W-1:0] watched_set,
    input logic [      TAG_W-1:0] watched_tag
);

  localparam WAYS = `RK_FILTER_WAYS;
  localparam SETS = ENTRIES / WAYS;
  localparam REGION_W = SET_W + TAG_W;
  localparam ENTRY_W = `RK_FILTER_STATE_W + TAG_W + `RK_MASK_W;
  localparam ROW_W = WAYS * ENTRY_W;
  localparam TAG_LSB = `RK_MASK_W;
  localparam STATE_LSB = `RK_MASK_W + TAG_W;
  localparam [2:0] KIND_DONE = 3'd0;
  localparam [2:0] KIND_HOST = 3'd1;
  localparam [2:0] KIND_WALK = 3'd3;
  localparam [3:0] SENT = 4'd6;

  // Environment bounds: a host operation at most once in HOP_GAP cycles (1
  // for every cycle), the handler blocks a recall for at most BLOCK_CYCLES
  // after its snapshot, SNP takes an offered Recall by its READY_CYCLES-th
  // cycle, and RecallAck comes at most ACK_CYCLES after the Recall was taken
  localparam BLOCK_CYCLES = 2;
  localparam READY_CYCLES = 2;
  localparam ACK_CYCLES = 3;

  // The specification's drain length: DRAIN_SLACK, STEP_CYCLES for every set
  // walked, and for every recall completed during the drain its latency and
  // two steps, plus one latency more. A recall's latency runs from its
  // snapshot to its wake, the cycle after its completion decides. Cycles of
  // the set clear after reset are not counted, since the walk starts after it.
  localparam STEP_CYCLES = 17;
  localparam DRAIN_SLACK = 4;
  // A recall then wakes its set within RECALL_LATENCY of its snapshot. Its
  // completion can wait behind write-backs of host operations, a walk step
  // and the hold after it, and the other tracker's completion.
  localparam RECALL_LATENCY = 25;
  localparam COUNT_W = 10;

  // Design under proof, wired as rk_filter wires it
  logic                         s_lookup_ready;
  logic                         m_lookup_valid;
  logic                         m_lookup_host_held;
  logic                         s_hop_ready;
  logic                         m_hop_valid;
  logic [ `RK_HOP_RESULT_W-1:0] m_hop_result;
  logic                         done_valid;
  logic                         done_ready;
  logic [        TRACKER_W-1:0] done_tracker;
  logic [            SET_W-1:0] done_set;
  logic [                  2:0] done_way;
  logic                         done_pending;
  logic                         tracker_free;
  logic [        TRACKER_W-1:0] tracker_free_index;
  logic                         claim_valid;
  logic [        TRACKER_W-1:0] claim_tracker;
  logic                         release_valid;
  logic [        TRACKER_W-1:0] release_tracker;
  logic                         start_valid;
  logic [        TRACKER_W-1:0] start_tracker;
  logic [            SET_W-1:0] start_set;
  logic [                  2:0] start_way;
  logic [`RK_REGION_ADDR_W-1:0] start_region;
  logic [       `RK_MASK_W-1:0] start_mask;
  logic                         walk_valid;
  logic                         walk_ready;
  logic [            SET_W-1:0] walk_set;
  logic [              TAG_W:0] walk_low;
  logic [            TAG_W+1:0] walk_high;
  logic [             WAYS-1:0] walk_ways;
  logic                         walk_result_valid;
  logic [             WAYS-1:0] walk_result_ways;
  logic [         TRACKERS-1:0] busy_trackers;
  logic                         m_recall_valid;
  logic [       `RK_SLOT_W-1:0] m_recall_header;
  logic                         s_drain_ready;
  logic                         m_drain_done;

  rk_filter_pipe #(
      .ENTRIES  (ENTRIES),
      .SET_W    (SET_W),
      .TAG_W    (TAG_W),
      .TRACKER_W(TRACKER_W)
  ) u_pipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .trusted           (1'b1),
      .s_lookup_valid    (1'b0),
      .s_lookup_ready    (s_lookup_ready),
      .s_lookup_line     ('0),
      .s_lookup_id       ('0),
      .m_lookup_valid    (m_lookup_valid),
      .m_lookup_id       (),
      .m_lookup_host_held(m_lookup_host_held),
      .s_hop_valid       (s_hop_valid),
      .s_hop_ready       (s_hop_ready),
      .s_hop_tracker     ('0),
      .s_hop_line        ({{(`RK_LINE_ADDR_W - REGION_W - 3) {1'b0}}, hop_line}),
      .s_hop_write       (s_hop_write),
      .m_hop_valid       (m_hop_valid),
      .m_hop_tracker     (),
      .m_hop_result      (m_hop_result),
      .m_wake_valid      (),
      .m_wake_set        (),
      .s_done_valid      (done_valid),
      .s_done_ready      (done_ready),
      .s_done_tracker    (done_tracker),
      .s_done_set        (done_set),
      .s_done_way        (done_way),
      .done_pending      (done_pending),
      .tracker_free      (tracker_free),
      .tracker_free_index(tracker_free_index),
      .claim_valid       (claim_valid),
      .claim_tracker     (claim_tracker),
      .release_valid     (release_valid),
      .release_tracker   (release_tracker),
      .start_valid       (start_valid),
      .start_tracker     (start_tracker),
      .start_set         (start_set),
      .start_way         (start_way),
      .start_region      (start_region),
      .start_mask        (start_mask),
      .s_walk_valid      (walk_valid),
      .s_walk_ready      (walk_ready),
      .s_walk_set        (walk_set),
      .s_walk_low        (walk_low),
      .s_walk_high       (walk_high),
      .s_walk_ways       (walk_ways),
      .walk_result_valid (walk_result_valid),
      .walk_result_ways  (walk_result_ways),
      .inserted          (),
      .freed             (),
      .stat_victim_wait  (),
      .stat_parked       (),
      .init_busy         ()
  );

  rk_recall_table #(
      .TRACKERS (TRACKERS),
      .SET_W    (SET_W),
      .TRACKER_W(TRACKER_W)
  ) u_recalls (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (1'b1),
      .link_down         (1'b0),
      .free_valid        (tracker_free),
      .free_index        (tracker_free_index),
      .claim_valid       (claim_valid),
      .claim_tracker     (claim_tracker),
      .start_valid       (start_valid),
      .start_tracker     (start_tracker),
      .start_way         (start_way),
      .start_region      (start_region),
      .start_mask        (start_mask),
      .release_valid     (release_valid),
      .release_tracker   (release_tracker),
      .s_recall_blocked  (s_recall_blocked),
      .tx_dat_taken      (1'b0),
      .tx_rsp_taken      (1'b0),
      .tx_dat_sent       ('0),
      .tx_rsp_sent       ('0),
      .m_recall_valid    (m_recall_valid),
      .m_recall_ready    (m_recall_ready),
      .m_recall_header   (m_recall_header),
      .s_recall_ack_valid(s_recall_ack_valid),
      .s_recall_ack_tag  ({{(`RK_RECALL_TAG_W - TRACKER_W) {1'b0}}, ack_tracker}),
      .m_done_valid      (done_valid),
      .m_done_ready      (done_ready),
      .m_done_tracker    (done_tracker),
      .m_done_set        (done_set),
      .m_done_way        (done_way),
      .done_pending      (done_pending),
      .busy_trackers     (busy_trackers),
      .recalls_in_flight (),
      .stat_recall_done  (),
      .evt_protocol_error()
  );

  rk_filter_walk #(
      .ENTRIES (ENTRIES),
      .TRACKERS(TRACKERS),
      .SET_W   (SET_W),
      .TAG_W   (TAG_W)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_drain_valid    (s_drain_valid),
      .s_drain_ready    (s_drain_ready),
      .s_drain_first    ({{(`RK_REGION_ADDR_W - REGION_W) {1'b0}}, range_first}),
      .s_drain_limit    ({{(`RK_REGION_ADDR_W - REGION_W) {1'b0}}, range_limit}),
      .m_drain_done     (m_drain_done),
      .m_walk_valid     (walk_valid),
      .m_walk_ready     (walk_ready),
      .m_walk_set       (walk_set),
      .m_walk_low       (walk_low),
      .m_walk_high      (walk_high),
      .m_walk_ways      (walk_ways),
      .walk_result_valid(walk_result_valid),
      .walk_result_ways (walk_result_ways),
      .busy_trackers    (busy_trackers)
  );

  // Reset in the first cycle, and at will afterwards except in the bounded
  // jobs, and the range and region fixed
  logic                started_reg = 1'b0;
  logic [REGION_W-1:0] range_first_reg;
  logic [  REGION_W:0] range_limit_reg;
  logic [   SET_W-1:0] watched_set_reg;
  logic [   TAG_W-1:0] watched_tag_reg;

  always_ff @(posedge clk) begin
    started_reg     <= 1'b1;
    range_first_reg <= range_first;
    range_limit_reg <= range_limit;
    watched_set_reg <= watched_set;
    watched_tag_reg <= watched_tag;
  end

  // Tracker ages: cycles since the snapshot, and since the Recall was taken
  logic [COUNT_W-1:0] age_reg       [TRACKERS];
  logic [COUNT_W-1:0] sent_age_reg  [TRACKERS];
  logic [COUNT_W-1:0] offer_age_reg;
  logic [COUNT_W-1:0] hop_gap_reg;

  always_ff @(posedge clk) begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (!rst_n || u_recalls.state_reg[tracker] == 4'd0) begin
        age_reg[tracker] <= '0;
      end else if (age_reg[tracker] != '1) begin
        age_reg[tracker] <= age_reg[tracker] + 1'b1;
      end
      if (!rst_n || u_recalls.state_reg[tracker] != SENT) begin
        sent_age_reg[tracker] <= '0;
      end else if (sent_age_reg[tracker] != '1) begin
        sent_age_reg[tracker] <= sent_age_reg[tracker] + 1'b1;
      end
    end
    if (!rst_n || !m_recall_valid || m_recall_ready) begin
      offer_age_reg <= '0;
    end else begin
      offer_age_reg <= offer_age_reg + 1'b1;
    end
    if (!rst_n) begin
      hop_gap_reg <= HOP_GAP;
    end else if (s_hop_valid && s_hop_ready) begin
      hop_gap_reg <= '0;
    end else if (hop_gap_reg != '1) begin
      hop_gap_reg <= hop_gap_reg + 1'b1;
    end
  end

  always_comb begin
    if (!started_reg) begin
      assume (!rst_n);
    end else begin
`ifdef BOUNDED
      assume (rst_n);
`endif
      assume (range_first == range_first_reg);
      assume (range_limit == range_limit_reg);
      assume (watched_set == watched_set_reg);
      assume (watched_tag == watched_tag_reg);
    end
    assume (range_limit <= (1 << REGION_W));
    assume (!s_hop_valid || hop_gap_reg >= HOP_GAP - 1);
    assume (!s_recall_ack_valid || u_recalls.state_reg[ack_tracker] == SENT);
    assume (m_recall_ready || offer_age_reg < READY_CYCLES - 1);
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      assume (!s_recall_blocked[tracker] || age_reg[tracker] <= BLOCK_CYCLES);
      assume (!(u_recalls.state_reg[tracker] == SENT && sent_age_reg[tracker] >= ACK_CYCLES - 1) ||
              (s_recall_ack_valid && ack_tracker == tracker));
    end
  end

  logic checking;

  assign checking = started_reg && rst_n;

  // Entry fields and the range
  function automatic logic [`RK_FILTER_STATE_W-1:0] state_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(logic [ROW_W-1:0] bits, int way);
    return bits[way*ENTRY_W+TAG_LSB+:TAG_W];
  endfunction

  function automatic logic in_range(logic [TAG_W-1:0] tag, logic [SET_W-1:0] set);
    logic [REGION_W:0] region;
    region   = {1'b0, tag, set};
    in_range = region >= {1'b0, range_first_reg} && region < range_limit_reg;
  endfunction

  // Decisions seen by the proof
  logic decide;
  logic decide_watched;
  logic decide_walk;
  logic watched_freed;
  logic insert_in_range;
  logic [TAG_W-1:0] walk_start_tag;

  assign decide = u_pipe.s2_valid_reg;
  assign decide_watched = decide && u_pipe.s2_set_reg == watched_set_reg;
  assign decide_walk = decide && u_pipe.s2_kind_reg == KIND_WALK;
  assign watched_freed = decide_watched && u_pipe.s2_kind_reg == KIND_DONE && tag_of(
      u_pipe.row, u_pipe.s2_way_reg
  ) == watched_tag_reg;
  assign insert_in_range = u_pipe.insert && in_range(u_pipe.s2_tag_reg, u_pipe.s2_set_reg);
  assign walk_start_tag = tag_of(u_pipe.row, u_pipe.start_at);

  // The followed region as last decided
  logic watched_held_reg;
  logic watched_recalling_reg;
  logic watched_held_next;
  logic watched_recalling_next;

  always_comb begin
    watched_held_next      = 1'b0;
    watched_recalling_next = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (state_of(
              u_pipe.new_row, way
          ) != `RK_FILTER_INVALID && tag_of(
              u_pipe.new_row, way
          ) == watched_tag_reg) begin
        watched_held_next      = 1'b1;
        watched_recalling_next = state_of(u_pipe.new_row, way) == `RK_FILTER_RECALLING;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_held_reg      <= 1'b0;
      watched_recalling_reg <= 1'b0;
    end else if (decide_watched && u_pipe.modifies) begin
      watched_held_reg      <= watched_held_next;
      watched_recalling_reg <= watched_recalling_next;
    end
  end

  // The drain: command outstanding, cycles, sets walked, and the recalls
  // completed during it with the longest latency among them
  logic               accept;
  logic               drain_pending_reg;
  logic               watched_owed_reg;
  logic [COUNT_W-1:0] elapsed_reg;
  logic [COUNT_W-1:0] walked_reg;
  logic [COUNT_W-1:0] longest_reg;
  logic [COUNT_W-1:0] completions_reg;
  logic [COUNT_W-1:0] release_latency;
  logic [ REGION_W:0] range_span;

  assign accept = s_drain_valid && s_drain_ready;
  assign release_latency = age_reg[release_tracker] + 1'b1;
  assign range_span = range_limit_reg - {1'b0, range_first_reg};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_pending_reg <= 1'b0;
      watched_owed_reg  <= 1'b0;
    end else begin
      if (accept) begin
        drain_pending_reg <= 1'b1;
      end else if (m_drain_done) begin
        drain_pending_reg <= 1'b0;
      end
      if (accept) begin
        watched_owed_reg <= watched_held_reg && !watched_freed &&
            in_range(watched_tag_reg, watched_set_reg);
      end else if (watched_freed) begin
        watched_owed_reg <= 1'b0;
      end
    end

    if (accept) begin
      elapsed_reg <= u_pipe.init_reg ? 0 : 1;
      walked_reg <= range_limit_reg <= {1'b0, range_first_reg} ? '0 :
          range_span >= SETS ? SETS : range_span;
      longest_reg <= '0;
      completions_reg <= '0;
    end else begin
      if (elapsed_reg != '1 && !u_pipe.init_reg) begin
        elapsed_reg <= elapsed_reg + 1'b1;
      end
      if (release_valid && release_latency > longest_reg) begin
        longest_reg <= release_latency;
      end
      completions_reg <= completions_reg + release_valid;
    end
  end

  logic [COUNT_W-1:0] drain_bound;
  logic [COUNT_W-1:0] drain_limit;

  // While the drain runs, every recall under way counts as if it completed
  // now, with its age so far as its latency
  logic [COUNT_W-1:0] waited;
  logic [COUNT_W-1:0] under_way;

  always_comb begin
    waited    = longest_reg;
    under_way = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (u_recalls.state_reg[tracker] != 4'd0) begin
        under_way = under_way + 1'b1;
        if (age_reg[tracker] + 1'b1 > waited) begin
          waited = age_reg[tracker] + 1'b1;
        end
      end
    end
  end

  assign drain_bound = DRAIN_SLACK + STEP_CYCLES * walked_reg +
      completions_reg * (longest_reg + 2 * STEP_CYCLES) + longest_reg;
  assign drain_limit = DRAIN_SLACK + STEP_CYCLES * walked_reg +
      (completions_reg + under_way) * (waited + 2 * STEP_CYCLES) + waited;

`ifdef VISIT
  // Every region of the range that held an entry at the start is recalled
  // before done, and the walk leaves its set only once it is recalling or
  // freed
  always_comb begin
    if (checking) begin
      drain_recalls_held : assert (!(m_drain_done && drain_pending_reg) || !watched_owed_reg);
      walk_leaves_recalled :
      assert (!(walk_result_valid && walk_result_ways == '0 && u_walk.set_reg == watched_set_reg &&
                watched_owed_reg) || watched_recalling_reg);
    end
  end
`endif

`ifdef RANGE
  // The walk recalls nothing outside its range
  always_comb begin
    if (checking) begin
      walk_recalls_range :
      assert (!(decide_walk && u_pipe.start) || in_range(walk_start_tag, u_pipe.s2_set_reg));
    end
  end
`endif

`ifdef ONCE
  // One done for every drain taken, and none without one
  always_comb begin
    if (checking) begin
      done_for_drain : assert (!m_drain_done || drain_pending_reg);
      drain_taken_when_idle : assert (!accept || !drain_pending_reg || m_drain_done);
    end
  end
`endif

`ifdef BOUND
  // Done within the specification's length with the recall latencies seen,
  // and never past it counting the recalls still under way, which the
  // environment ends within RECALL_LATENCY
  always_comb begin
    if (checking) begin
      recall_latency : assert (!release_valid || release_latency <= RECALL_LATENCY);
      drain_within_bound :
      assert (!(m_drain_done && drain_pending_reg) || elapsed_reg <= drain_bound);
      drain_ends : assert (!drain_pending_reg || elapsed_reg <= drain_limit);
    end
  end
`endif

`ifdef COVER
  // A drain that recalls the followed region while a host operation inserts
  logic inserted_during_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      inserted_during_reg <= 1'b0;
    end else if (drain_pending_reg && insert_in_range) begin
      inserted_during_reg <= 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      drain_done : cover (m_drain_done && drain_pending_reg);
      drain_recalled_watched : cover (drain_pending_reg && watched_owed_reg && watched_freed);
      drain_done_after_insert :
      cover (m_drain_done && drain_pending_reg && inserted_during_reg && longest_reg != '0);
    end
  end
`endif

endmodule
