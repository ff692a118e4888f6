// Recall trackers with a model of the pipeline, the handler and the link port
`include "rk_defs.vh"

module rk_recall_table_formal #(
    parameter TRACKERS  = 2,
    parameter TRACKER_W = 1,
    parameter SET_W     = 2,
    parameter ANSWER_W  = 4,
    parameter HELD_MAX  = 5
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic link_down,

    input logic                         claim_valid,
    input logic [                  2:0] claim_way,
    input logic [`RK_REGION_ADDR_W-1:0] claim_region,
    input logic [       `RK_MASK_W-1:0] claim_mask,
    input logic                         release_valid,
    input logic [        TRACKER_W-1:0] release_tracker,

    input logic [        TRACKERS-1:0] s_recall_blocked,
    input logic                        tx_dat_taken,
    input logic                        tx_rsp_taken,
    input logic [`RK_SLOT_COUNT_W-1:0] tx_dat_sent,
    input logic [`RK_SLOT_COUNT_W-1:0] tx_rsp_sent,

    input logic                        m_recall_ready,
    input logic                        s_recall_ack_valid,
    input logic [`RK_RECALL_TAG_W-1:0] s_recall_ack_tag,
    input logic                        m_done_ready
);

  localparam [3:0] FREE = 4'd0;
  localparam [3:0] SNAP = 4'd1;
  localparam [3:0] BLOCKED = 4'd2;
  localparam [3:0] DRAINING = 4'd3;
  localparam [3:0] READY = 4'd4;
  localparam [3:0] OFFERED = 4'd5;
  localparam [3:0] SENT = 4'd6;
  localparam [3:0] DONE = 4'd7;
  localparam [3:0] COMPLETING = 4'd8;

  // Offer and completion bounds, as the specification gives them
  localparam OFFER_BOUND = TRACKERS + 2;
  localparam DONE_BOUND = TRACKERS + 1;
  localparam HELD_W = 3;
  localparam WAIT_W = 4;

  logic                  free_valid;
  logic [ TRACKER_W-1:0] free_index;
  logic                  m_recall_valid;
  logic [`RK_SLOT_W-1:0] m_recall_header;
  logic                  m_done_valid;
  logic [ TRACKER_W-1:0] m_done_tracker;
  logic                  stat_recall_done;
  logic                  evt_protocol_error;
  logic                  start_valid_reg;
  logic [ TRACKER_W-1:0] start_tracker_reg;

  rk_recall_table #(
      .TRACKERS (TRACKERS),
      .SET_W    (SET_W),
      .TRACKER_W(TRACKER_W),
      .ANSWER_W (ANSWER_W)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (link_up),
      .link_down         (link_down),
      .free_valid        (free_valid),
      .free_index        (free_index),
      .claim_valid       (claim_valid),
      .claim_tracker     (free_index),
      .start_valid       (start_valid_reg),
      .start_tracker     (start_tracker_reg),
      .start_way         (claim_way),
      .start_region      (claim_region),
      .start_mask        (claim_mask),
      .release_valid     (release_valid),
      .release_tracker   (release_tracker),
      .s_recall_blocked  (s_recall_blocked),
      .tx_dat_taken      (tx_dat_taken),
      .tx_rsp_taken      (tx_rsp_taken),
      .tx_dat_sent       (tx_dat_sent),
      .tx_rsp_sent       (tx_rsp_sent),
      .m_recall_valid    (m_recall_valid),
      .m_recall_ready    (m_recall_ready),
      .m_recall_header   (m_recall_header),
      .s_recall_ack_valid(s_recall_ack_valid),
      .s_recall_ack_tag  (s_recall_ack_tag),
      .m_done_valid      (m_done_valid),
      .m_done_ready      (m_done_ready),
      .m_done_tracker    (m_done_tracker),
      .m_done_set        (),
      .m_done_way        (),
      .done_pending      (),
      .busy_trackers     (),
      .recalls_in_flight (),
      .stat_recall_done  (stat_recall_done),
      .evt_protocol_error(evt_protocol_error)
  );

  // Reset in the first cycle
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Pipeline: claims a free tracker, loads it the next cycle, releases only a
  // completing one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid_reg <= 1'b0;
    end else begin
      start_valid_reg <= claim_valid;
    end
    start_tracker_reg <= free_index;
  end

  // Link port: answers held per channel, sent oldest first, all dropped while
  // the link is down
  logic [HELD_W-1:0] dat_held_reg;
  logic [HELD_W-1:0] rsp_held_reg;
  logic [HELD_W-1:0] dat_held_next;
  logic [HELD_W-1:0] rsp_held_next;

  assign dat_held_next = !link_up ? '0 : dat_held_reg + tx_dat_taken - tx_dat_sent[HELD_W-1:0];
  assign rsp_held_next = !link_up ? '0 : rsp_held_reg + tx_rsp_taken - tx_rsp_sent[HELD_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_held_reg <= '0;
      rsp_held_reg <= '0;
    end else begin
      dat_held_reg <= dat_held_next;
      rsp_held_reg <= rsp_held_next;
    end
  end

  always_comb begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!claim_valid || free_valid);
      assume (!release_valid || (u_table.state_reg[release_tracker] == COMPLETING &&
                                 !(m_done_valid && m_done_tracker == release_tracker)));
      assume (s_recall_ack_tag < TRACKERS);
      assume (tx_dat_sent <= dat_held_reg);
      assume (tx_rsp_sent <= rsp_held_reg);
      assume (dat_held_reg + tx_dat_taken <= HELD_MAX);
      assume (rsp_held_reg + tx_rsp_taken <= HELD_MAX);
    end
  end

  // Answers each tracker must follow that are still in the link port. The
  // mark covers every answer taken up to the snapshot and up to the last
  // cycle the handler blocks the tracker; sends take the oldest first.
  logic [HELD_W-1:0] dat_ahead_reg[TRACKERS];
  logic [HELD_W-1:0] rsp_ahead_reg[TRACKERS];
  logic [WAIT_W-1:0] offer_wait_reg[TRACKERS];
  logic [WAIT_W-1:0] done_wait_reg[TRACKERS];
  logic [TRACKERS-1:0] owed_reg;
  logic [3:0] state_before_reg[TRACKERS];
  logic ack_valid_before_reg;
  logic [`RK_RECALL_TAG_W-1:0] ack_tag_before_reg;
  logic ack_stray_before_reg;
  logic done_due_reg;
  logic any_done;
  logic steady;
  logic done_taken;

  assign steady = link_up && !link_down && m_recall_ready && m_done_ready;
  assign done_taken = m_done_valid && m_done_ready;

  always_ff @(posedge clk) begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (!rst_n || !link_up) begin
        dat_ahead_reg[tracker] <= '0;
        rsp_ahead_reg[tracker] <= '0;
      end else if (u_table.state_reg[tracker] == SNAP ||
                   (u_table.state_reg[tracker] == BLOCKED && s_recall_blocked[tracker])) begin
        dat_ahead_reg[tracker] <= dat_held_next;
        rsp_ahead_reg[tracker] <= rsp_held_next;
      end else begin
        dat_ahead_reg[tracker] <= dat_ahead_reg[tracker] > tx_dat_sent ?
            dat_ahead_reg[tracker] - tx_dat_sent[HELD_W-1:0] : '0;
        rsp_ahead_reg[tracker] <= rsp_ahead_reg[tracker] > tx_rsp_sent ?
            rsp_ahead_reg[tracker] - tx_rsp_sent[HELD_W-1:0] : '0;
      end

      // Cycles waited with nothing ahead, while the link and both readies hold
      if (!rst_n || !steady || dat_ahead_reg[tracker] != '0 || rsp_ahead_reg[tracker] != '0 ||
          !(u_table.state_reg[tracker] == DRAINING || u_table.state_reg[tracker] == READY ||
            u_table.state_reg[tracker] == OFFERED)) begin
        offer_wait_reg[tracker] <= '0;
      end else if (offer_wait_reg[tracker] != '1) begin
        offer_wait_reg[tracker] <= offer_wait_reg[tracker] + 1'b1;
      end

      // Cycles from RecallAck to the completion hand-off
      if (!rst_n || !m_done_ready || !(u_table.state_reg[tracker] == DONE ||
          (m_done_valid && m_done_tracker == tracker))) begin
        done_wait_reg[tracker] <= '0;
      end else if (done_wait_reg[tracker] != '1) begin
        done_wait_reg[tracker] <= done_wait_reg[tracker] + 1'b1;
      end

      // A claim owes one completion
      if (!rst_n) begin
        owed_reg[tracker] <= 1'b0;
      end else if (claim_valid && free_index == tracker) begin
        owed_reg[tracker] <= 1'b1;
      end else if (done_taken && m_done_tracker == tracker) begin
        owed_reg[tracker] <= 1'b0;
      end

      state_before_reg[tracker] <= u_table.state_reg[tracker];
    end
    ack_valid_before_reg <= rst_n && s_recall_ack_valid;
    ack_tag_before_reg <= s_recall_ack_tag;
    ack_stray_before_reg <= rst_n && s_recall_ack_valid &&
        u_table.state_reg[s_recall_ack_tag] != SENT;
    done_due_reg <= rst_n && (!m_done_valid || m_done_ready) && any_done;
  end

  // Properties
  logic ahead_clear;
  logic claimed_owed;
  logic done_owed;
  logic [3:0] offer_state;
  logic [TRACKERS-1:0] mark_matches;
  logic [TRACKERS-1:0] owed_matches;
  logic [ANSWER_W-1:0] dat_diff;
  logic [ANSWER_W-1:0] rsp_diff;
  logic [ANSWER_W-1:0] dat_ahead_wide;
  logic [ANSWER_W-1:0] rsp_ahead_wide;
  logic [3:0] state;
  logic handing;

  assign ahead_clear = dat_ahead_reg[u_table.offer_tracker_reg] == '0 &&
      rsp_ahead_reg[u_table.offer_tracker_reg] == '0;
  assign claimed_owed = owed_reg[free_index];
  assign done_owed = owed_reg[m_done_tracker];
  assign offer_state = u_table.state_reg[u_table.offer_tracker_reg];

  // Helper invariants: while a tracker drains, its mark is exactly the
  // answers ahead beyond the sent count, and a claim is owed until handed on
  always_comb begin
    any_done = 1'b0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      any_done |= u_table.state_reg[tracker] == DONE;
    end
  end

  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      state = u_table.state_reg[tracker];
      dat_diff = u_table.dat_sent_reg - u_table.dat_mark_reg[tracker];
      rsp_diff = u_table.rsp_sent_reg - u_table.rsp_mark_reg[tracker];
      dat_ahead_wide = {{(ANSWER_W - HELD_W) {1'b0}}, dat_ahead_reg[tracker]};
      rsp_ahead_wide = {{(ANSWER_W - HELD_W) {1'b0}}, rsp_ahead_reg[tracker]};
      mark_matches[tracker] = state != DRAINING ||
          ((u_table.dat_clear_reg[tracker] ? dat_ahead_wide == '0 :
            dat_ahead_wide != '0 ? dat_diff == -dat_ahead_wide : !dat_diff[ANSWER_W-1]) &&
           (u_table.rsp_clear_reg[tracker] ? rsp_ahead_wide == '0 :
            rsp_ahead_wide != '0 ? rsp_diff == -rsp_ahead_wide : !rsp_diff[ANSWER_W-1]));
      handing = m_done_valid && m_done_tracker == tracker;
      owed_matches[tracker] = owed_reg[tracker] ==
          ((state != FREE && state != COMPLETING) || (state == COMPLETING && handing));
    end
  end

  always_comb begin
    if (started_reg && rst_n) begin
`ifdef ORDER
      recall_after_answers : assert (!m_recall_valid || ahead_clear);
      offer_matches_state : assert (!m_recall_valid || offer_state == OFFERED);
      counts_track_held :
      assert (u_table.dat_taken_reg - u_table.dat_sent_reg ==
              {{(ANSWER_W - HELD_W) {1'b0}}, dat_held_reg} &&
              u_table.rsp_taken_reg - u_table.rsp_sent_reg ==
              {{(ANSWER_W - HELD_W) {1'b0}}, rsp_held_reg});
      mark_tracks_ahead : assert (&mark_matches);
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        assert (offer_wait_reg[tracker] <= OFFER_BOUND);
        assert (dat_ahead_reg[tracker] <= dat_held_reg && rsp_ahead_reg[tracker] <= rsp_held_reg);
      end
`endif
`ifdef COMPLETE
      claim_completed_first : assert (!claim_valid || !claimed_owed);
      done_once : assert (!m_done_valid || done_owed);
      owed_tracks_state : assert (&owed_matches);
      done_handed_when_ready : assert (!done_due_reg || m_done_valid);
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        assert (done_wait_reg[tracker] <= DONE_BOUND);
      end
`endif
`ifdef STRAY
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        assert (!(u_table.state_reg[tracker] == DONE && state_before_reg[tracker] != DONE) ||
                (state_before_reg[tracker] == SENT && ack_valid_before_reg &&
                 ack_tag_before_reg == tracker));
      end
      stray_ack_counted_as_error : assert (evt_protocol_error == ack_stray_before_reg);
      stray_ack_not_done : assert (!(stat_recall_done && ack_stray_before_reg));
`endif
    end
  end

endmodule
