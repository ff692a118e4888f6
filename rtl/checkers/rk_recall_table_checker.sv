// Recall tracker invariants, bound into rk_recall_table
`include "rk_defs.vh"

module rk_recall_table_checker #(
    parameter TRACKERS = 32,
    parameter SET_W = 10,
    parameter TRACKER_W = 5,
    parameter ANSWER_W = 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         link_up,
    input logic                         link_down,
    input logic [                  3:0] state           [TRACKERS],
    input logic [`RK_REGION_ADDR_W-1:0] region          [TRACKERS],
    input logic                         claim_valid,
    input logic [        TRACKER_W-1:0] claim_tracker,
    input logic                         release_valid,
    input logic [        TRACKER_W-1:0] release_tracker,
    input logic [         TRACKERS-1:0] blocked,
    input logic                         offer_load,
    input logic [        TRACKER_W-1:0] offer_index,
    input logic                         offer_valid,
    input logic [        TRACKER_W-1:0] offer_tracker,
    input logic [         ANSWER_W-1:0] dat_taken,
    input logic [         ANSWER_W-1:0] dat_sent,
    input logic [         ANSWER_W-1:0] rsp_taken,
    input logic [         ANSWER_W-1:0] rsp_sent,
    input logic [   $clog2(TRACKERS):0] busy_count,
    input logic                         tx_dat_taken,
    input logic                         tx_rsp_taken,
    input logic [ `RK_SLOT_COUNT_W-1:0] tx_dat_sent,
    input logic [ `RK_SLOT_COUNT_W-1:0] tx_rsp_sent,
    input logic                         recall_ready,
    input logic                         done_valid,
    input logic                         done_ready,
    input logic [        TRACKER_W-1:0] done_tracker,
    input logic                         ack_valid,
    input logic [ `RK_RECALL_TAG_W-1:0] ack_tag,
    input logic                         stat_recall_done,
    input logic                         protocol_error,
    input logic [         ANSWER_W-1:0] dat_mark        [TRACKERS],
    input logic [         ANSWER_W-1:0] rsp_mark        [TRACKERS],
    input logic [         TRACKERS-1:0] dat_clear,
    input logic [         TRACKERS-1:0] rsp_clear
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

  int   busy;
  logic shared_set;

  always_comb begin
    busy       = 0;
    shared_set = 1'b0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (state[tracker] != FREE) begin
        busy++;
      end
      for (int other = tracker + 1; other < TRACKERS; other++) begin
        if (state[tracker] > SNAP && state[other] > SNAP &&
            region[tracker][SET_W-1:0] == region[other][SET_W-1:0]) begin
          shared_set = 1'b1;
        end
      end
    end
  end

  claim_only_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid |-> state[claim_tracker] == FREE)
  else $error("recall tracker %0d claimed while busy", claim_tracker);

  release_only_completing :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> state[release_tracker] == COMPLETING)
  else $error("recall tracker %0d released before its completion", release_tracker);

  busy_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(busy_count) == busy)
  else $error("recalls in flight %0d, trackers busy %0d", busy_count, busy);

  one_recall_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_set)
  else $error("two recall trackers on one set");

  offer_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_load |-> state[offer_index] == READY && !blocked[offer_index] && link_up)
  else $error("recall tracker %0d offered while blocked", offer_index);

  offer_tracker_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid |-> state[offer_tracker] == OFFERED)
  else $error("Recall offered for tracker %0d, which is not offered", offer_tracker);

  logic [ANSWER_W-1:0] dat_held;
  logic [ANSWER_W-1:0] rsp_held;

  assign dat_held = dat_taken - dat_sent;
  assign rsp_held = rsp_taken - rsp_sent;

  answers_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !dat_held[ANSWER_W-1] && !rsp_held[ANSWER_W-1])
  else
    $error("link port holds %0d DAT and %0d RSP answers, past the count range", dat_held, rsp_held);

  // Answers each tracker must follow that are still in the link port: every
  // answer taken up to its snapshot, and up to the last cycle the handler
  // blocks it. Each channel sends its oldest answers first.
  localparam OFFER_BOUND = TRACKERS + 2;
  localparam WAIT_W = $clog2(OFFER_BOUND + 2) + 1;

  logic [ ANSWER_W-1:0] dat_held_next;
  logic [ ANSWER_W-1:0] rsp_held_next;
  logic [ ANSWER_W-1:0] dat_ahead_reg        [TRACKERS];
  logic [ ANSWER_W-1:0] rsp_ahead_reg        [TRACKERS];
  logic [   WAIT_W-1:0] offer_wait_reg       [TRACKERS];
  logic [ TRACKERS-1:0] owed_reg;
  logic [          3:0] state_before_reg     [TRACKERS];
  logic                 ack_valid_before_reg;
  logic [TRACKER_W-1:0] ack_tag_before_reg;
  logic                 steady;
  logic                 done_taken;
  logic                 any_done;

  logic [ ANSWER_W-1:0] dat_sent_now;
  logic [ ANSWER_W-1:0] rsp_sent_now;

  assign dat_sent_now = ANSWER_W'(tx_dat_sent);
  assign rsp_sent_now = ANSWER_W'(tx_rsp_sent);
  assign dat_held_next = link_up ? dat_held + ANSWER_W'(tx_dat_taken) - dat_sent_now : '0;
  assign rsp_held_next = link_up ? rsp_held + ANSWER_W'(tx_rsp_taken) - rsp_sent_now : '0;
  assign steady = link_up && !link_down && recall_ready;
  assign done_taken = done_valid && done_ready;

  always_comb begin
    any_done = 1'b0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      any_done |= state[tracker] == DONE;
    end
  end

  always_ff @(posedge clk) begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (!rst_n || !link_up) begin
        dat_ahead_reg[tracker] <= '0;
        rsp_ahead_reg[tracker] <= '0;
      end else if (state[tracker] == SNAP || (state[tracker] == BLOCKED && blocked[tracker])) begin
        dat_ahead_reg[tracker] <= dat_held_next;
        rsp_ahead_reg[tracker] <= rsp_held_next;
      end else begin
        dat_ahead_reg[tracker] <= dat_ahead_reg[tracker] > dat_sent_now ?
            dat_ahead_reg[tracker] - dat_sent_now : '0;
        rsp_ahead_reg[tracker] <= rsp_ahead_reg[tracker] > rsp_sent_now ?
            rsp_ahead_reg[tracker] - rsp_sent_now : '0;
      end

      if (!rst_n || !steady || dat_ahead_reg[tracker] != '0 || rsp_ahead_reg[tracker] != '0 ||
          !(state[tracker] == DRAINING || state[tracker] == READY || state[tracker] == OFFERED)) begin
        offer_wait_reg[tracker] <= '0;
      end else if (offer_wait_reg[tracker] != '1) begin
        offer_wait_reg[tracker] <= offer_wait_reg[tracker] + 1'b1;
      end

      if (!rst_n) begin
        owed_reg[tracker] <= 1'b0;
      end else if (claim_valid && claim_tracker == TRACKER_W'(tracker)) begin
        owed_reg[tracker] <= 1'b1;
      end else if (done_taken && done_tracker == TRACKER_W'(tracker)) begin
        owed_reg[tracker] <= 1'b0;
      end

      state_before_reg[tracker] <= state[tracker];
    end
    ack_valid_before_reg <= ack_valid;
    ack_tag_before_reg   <= TRACKER_W'(ack_tag);
  end

  // Answers the link port holds by our own count, emptied by a link down
  logic [ANSWER_W-1:0] port_dat_reg;
  logic [ANSWER_W-1:0] port_rsp_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      port_dat_reg <= '0;
      port_rsp_reg <= '0;
    end else begin
      port_dat_reg <= port_dat_reg + ANSWER_W'(tx_dat_taken) - dat_sent_now;
      port_rsp_reg <= port_rsp_reg + ANSWER_W'(tx_rsp_taken) - rsp_sent_now;
    end
  end

  counts_track_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_held == port_dat_reg && rsp_held == port_rsp_reg)
  else
    $error(
        "counts say %0d DAT and %0d RSP answers held, the link port holds %0d and %0d",
        $sampled(
            dat_held
        ),
        $sampled(
            rsp_held
        ),
        $sampled(
            port_dat_reg
        ),
        $sampled(
            port_rsp_reg
        )
    );

  // While a tracker drains, its mark is the answers ahead of it beyond the
  // sent count, or behind it once the channel has passed
  logic [TRACKERS-1:0] mark_matches;
  logic [TRACKERS-1:0] ahead_held;
  logic [ANSWER_W-1:0] dat_gap;
  logic [ANSWER_W-1:0] rsp_gap;

  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      dat_gap = dat_sent - dat_mark[tracker];
      rsp_gap = rsp_sent - rsp_mark[tracker];
      mark_matches[tracker] = state[tracker] != DRAINING ||
          ((dat_clear[tracker] ? dat_ahead_reg[tracker] == '0 :
            dat_ahead_reg[tracker] != '0 ? dat_gap == -dat_ahead_reg[tracker] :
            !dat_gap[ANSWER_W-1]) &&
           (rsp_clear[tracker] ? rsp_ahead_reg[tracker] == '0 :
            rsp_ahead_reg[tracker] != '0 ? rsp_gap == -rsp_ahead_reg[tracker] :
            !rsp_gap[ANSWER_W-1]));
      ahead_held[tracker] = dat_ahead_reg[tracker] <= port_dat_reg &&
          rsp_ahead_reg[tracker] <= port_rsp_reg;
    end
  end

  mark_tracks_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) &mark_matches)
  else
    $error("answer marks of draining trackers %b off their answers ahead", $sampled(~mark_matches));

  ahead_within_held :
  assert property (@(posedge clk) disable iff (!rst_n) &ahead_held)
  else $error("trackers %b follow more answers than the link port holds", $sampled(~ahead_held));

  // Order and bound of Recall offers
  recall_after_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid |-> dat_ahead_reg[offer_tracker] == '0 && rsp_ahead_reg[offer_tracker] == '0)
  else
    $error(
        "Recall of tracker %0d offered with %0d DAT and %0d RSP answers ahead of it unsent",
        offer_tracker,
        dat_ahead_reg[offer_tracker],
        rsp_ahead_reg[offer_tracker]
    );

  // Completion once per claim
  claim_completed_first :
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid |-> !owed_reg[claim_tracker])
  else
    $error("recall tracker %0d claimed again before its completion was handed on", claim_tracker);

  done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> owed_reg[done_tracker])
  else $error("completion of recall tracker %0d handed on twice or unclaimed", done_tracker);

  done_handed_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (!done_valid || done_ready) && any_done |=> done_valid)
  else $error("a recall tracker is done but no completion was offered");

  // A claim is owed until its completion is handed on
  logic [TRACKERS-1:0] owed_matches;

  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      owed_matches[tracker] = owed_reg[tracker] == ((state[tracker] != FREE &&
          state[tracker] != COMPLETING) || (state[tracker] == COMPLETING && done_valid &&
          done_tracker == TRACKER_W'(tracker)));
    end
  end

  owed_tracks_state :
  assert property (@(posedge clk) disable iff (!rst_n) &owed_matches)
  else $error("completions owed %b do not match the tracker states", $sampled(owed_reg));

  // A RecallAck for no outstanding recall, or for a tracker that does not exist
  logic stray_ack;
  logic stray_before_reg;

  assign stray_ack = ack_valid && (int'(ack_tag) >= TRACKERS || state[ack_tag] != SENT);

  always_ff @(posedge clk) begin
    stray_before_reg <= rst_n && stray_ack;
  end

  stray_ack_counted_as_error :
  assert property (@(posedge clk) disable iff (!rst_n) protocol_error == stray_before_reg)
  else
    $error(
        "protocol error %b after a stray RecallAck %b",
        $sampled(
            protocol_error
        ),
        $sampled(
            stray_before_reg
        )
    );

  stray_ack_is_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && stray_ack |=> protocol_error && !stat_recall_done)
  else
    $error(
        "RecallAck for tracker %0d, which has no outstanding recall, was not ignored",
        $past(
            ack_tag
        )
    );

  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_tracker
    recall_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) offer_wait_reg[tracker] <= OFFER_BOUND)
    else
      $error(
          "Recall of tracker %0d not sent %0d cycles after its answers left", tracker, OFFER_BOUND
      );

    // The state a cycle back is kept in a register, because Verilator
    // refuses $past of an element of an unpacked array port.
    done_only_by_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[tracker] == DONE && state_before_reg[tracker] != DONE |->
        state_before_reg[tracker] == SENT && ack_valid_before_reg &&
        ack_tag_before_reg == TRACKER_W'(tracker))
    else $error("recall tracker %0d done without its RecallAck", tracker);
  end

endmodule
