// Recall trackers of the remote filter
//
// A tracker is claimed when the pipeline picks a victim and shows its region
// to the handler. It notes the link port's DAT and RSP answers taken so far,
// and again as long as the handler still holds answers of the region, and
// sends Recall on SNP once each channel has sent past its mark. It then waits
// for RecallAck, which it hands back to the pipeline as a completion.
// Recalls sent before a link down are sent again once the link is up.
`include "rk_defs.vh"

module rk_recall_table #(
    parameter TRACKERS = `RK_RECALL_TRACKERS,
    parameter SET_W = 10,
    parameter TRACKER_W = `RK_RECALL_TAG_W,
    parameter ANSWER_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire link_down,

    // Allocation and release by the pipeline
    output wire                         free_valid,
    output wire [        TRACKER_W-1:0] free_index,
    input  wire                         claim_valid,
    input  wire [        TRACKER_W-1:0] claim_tracker,
    input  wire                         start_valid,
    input  wire [        TRACKER_W-1:0] start_tracker,
    input  wire [                  2:0] start_way,
    input  wire [`RK_REGION_ADDR_W-1:0] start_region,
    input  wire [       `RK_MASK_W-1:0] start_mask,
    input  wire                         release_valid,
    input  wire [        TRACKER_W-1:0] release_tracker,

    // Handler answers still on their way out
    input wire [        TRACKERS-1:0] s_recall_blocked,
    input wire                        tx_dat_taken,
    input wire                        tx_rsp_taken,
    input wire [`RK_SLOT_COUNT_W-1:0] tx_dat_sent,
    input wire [`RK_SLOT_COUNT_W-1:0] tx_rsp_sent,

    // Recall on SNP and RecallAck
    output wire                        m_recall_valid,
    input  wire                        m_recall_ready,
    output wire [      `RK_SLOT_W-1:0] m_recall_header,
    input  wire                        s_recall_ack_valid,
    input  wire [`RK_RECALL_TAG_W-1:0] s_recall_ack_tag,

    // Completions to the pipeline
    output wire                 m_done_valid,
    input  wire                 m_done_ready,
    output wire [TRACKER_W-1:0] m_done_tracker,
    output wire [    SET_W-1:0] m_done_set,
    output wire [          2:0] m_done_way,
    output wire                 done_pending,
    output wire [ TRACKERS-1:0] busy_trackers,

    // Statistics
    output wire [$clog2(TRACKERS):0] recalls_in_flight,
    output wire                      stat_recall_done,
    output wire                      evt_protocol_error
);

  // Tracker states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] FREE = 4'd0;
  localparam [STATE_W-1:0] SNAP = 4'd1;
  localparam [STATE_W-1:0] BLOCKED = 4'd2;
  localparam [STATE_W-1:0] DRAINING = 4'd3;
  localparam [STATE_W-1:0] READY = 4'd4;
  localparam [STATE_W-1:0] OFFERED = 4'd5;
  localparam [STATE_W-1:0] SENT = 4'd6;
  localparam [STATE_W-1:0] DONE = 4'd7;
  localparam [STATE_W-1:0] COMPLETING = 4'd8;

  localparam COUNT_W = $clog2(TRACKERS) + 1;
  localparam [TRACKER_W:0] TRACKER_COUNT = TRACKERS;

  reg [STATE_W-1:0] state_reg[0:TRACKERS-1];
  reg [`RK_REGION_ADDR_W-1:0] region_reg[0:TRACKERS-1];
  reg [`RK_MASK_W-1:0] mask_reg[0:TRACKERS-1];
  reg [2:0] way_reg[0:TRACKERS-1];
  reg [ANSWER_W-1:0] dat_mark_reg[0:TRACKERS-1];
  reg [ANSWER_W-1:0] rsp_mark_reg[0:TRACKERS-1];
  reg [TRACKERS-1:0] dat_clear_reg;
  reg [TRACKERS-1:0] rsp_clear_reg;

  reg [ANSWER_W-1:0] dat_taken_reg;
  reg [ANSWER_W-1:0] rsp_taken_reg;
  reg [ANSWER_W-1:0] dat_sent_reg;
  reg [ANSWER_W-1:0] rsp_sent_reg;
  reg offer_valid_reg;
  reg [TRACKER_W-1:0] offer_tracker_reg;
  reg [`RK_SLOT_W-1:0] offer_header_reg;
  reg done_valid_reg;
  reg [TRACKER_W-1:0] done_tracker_reg;
  reg [SET_W-1:0] done_set_reg;
  reg [2:0] done_way_reg;
  reg [COUNT_W-1:0] busy_count_reg;
  reg ack_done_reg;
  reg ack_error_reg;

  // Free-running answer counts per channel. Each channel leaves in the order
  // it was taken, so an answer has gone once its channel's sent count has
  // passed the taken count noted with it. The counts wrap, and a mark is
  // passed when the sent count minus the mark has a clear sign bit. That
  // holds while fewer than half the count range is held in the link port,
  // far more than its queues (8 headers, 4 data beats) can hold. A channel
  // found passed is latched, because its sent count runs on while the other
  // channel is awaited and would wrap past the mark. A link down empties the
  // port, so every answer taken counts as sent.
  wire [ANSWER_W-1:0] dat_taken_next = dat_taken_reg + {{(ANSWER_W - 1) {1'b0}}, tx_dat_taken};
  wire [ANSWER_W-1:0] rsp_taken_next = rsp_taken_reg + {{(ANSWER_W - 1) {1'b0}}, tx_rsp_taken};
  wire [ANSWER_W-1:0] dat_sent_next =
      !link_up ? dat_taken_next : dat_sent_reg + {{(ANSWER_W - `RK_SLOT_COUNT_W) {1'b0}}, tx_dat_sent};
  wire [ANSWER_W-1:0] rsp_sent_next =
      !link_up ? rsp_taken_next : rsp_sent_reg + {{(ANSWER_W - `RK_SLOT_COUNT_W) {1'b0}}, tx_rsp_sent};

  // State vectors
  reg [TRACKERS-1:0] free_vector;
  reg [TRACKERS-1:0] ready_vector;
  reg [TRACKERS-1:0] done_vector;
  reg [TRACKERS-1:0] dat_passed;
  reg [TRACKERS-1:0] rsp_passed;
  reg [TRACKERS-1:0] passed_vector;
  reg [ANSWER_W-1:0] dat_gap;
  reg [ANSWER_W-1:0] rsp_gap;
  integer tracker;

  always @(*) begin
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      free_vector[tracker]   = state_reg[tracker] == FREE;
      ready_vector[tracker]  = state_reg[tracker] == READY;
      done_vector[tracker]   = state_reg[tracker] == DONE;
      dat_gap                = dat_sent_reg - dat_mark_reg[tracker];
      rsp_gap                = rsp_sent_reg - rsp_mark_reg[tracker];
      dat_passed[tracker]    = dat_clear_reg[tracker] || !dat_gap[ANSWER_W-1];
      rsp_passed[tracker]    = rsp_clear_reg[tracker] || !rsp_gap[ANSWER_W-1];
      passed_vector[tracker] = dat_passed[tracker] && rsp_passed[tracker];
    end
  end

  // Lowest free and lowest done tracker
  reg [TRACKER_W-1:0] free_first;
  reg [TRACKER_W-1:0] done_first;

  always @(*) begin
    free_first = {TRACKER_W{1'b0}};
    done_first = {TRACKER_W{1'b0}};
    for (tracker = TRACKERS - 1; tracker >= 0; tracker = tracker - 1) begin
      if (free_vector[tracker]) begin
        free_first = tracker[TRACKER_W-1:0];
      end
      if (done_vector[tracker]) begin
        done_first = tracker[TRACKER_W-1:0];
      end
    end
  end

  // Recall send order
  wire                 offer_taken = offer_valid_reg && m_recall_ready;
  wire                 offer_load = (!offer_valid_reg || offer_taken) && link_up && |ready_vector;
  wire [ TRACKERS-1:0] offer_grant;
  reg  [TRACKER_W-1:0] offer_index;

  rk_arb_rr #(
      .N(TRACKERS)
  ) u_offer_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ready_vector),
      .advance(offer_load),
      .grant  (offer_grant)
  );

  always @(*) begin
    offer_index = {TRACKER_W{1'b0}};
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      if (offer_grant[tracker]) begin
        offer_index = tracker[TRACKER_W-1:0];
      end
    end
  end

  reg [`RK_SLOT_W-1:0] offer_header;

  always @(*) begin
    offer_header = {`RK_SLOT_W{1'b0}};
    offer_header[`RK_HDR_OPCODE] = `RK_OP_RECALL;
    offer_header[`RK_HDR_MASK] = mask_reg[offer_index];
    offer_header[`RK_HDR_TAG] = {{(`RK_TAG_W - TRACKER_W) {1'b0}}, offer_index};
    offer_header[`RK_HDR_LINE] = {region_reg[offer_index], 3'b000};
  end

  // RecallAck. A tag past the last tracker names no recall, and the state
  // read for it is ignored.
  wire ack_known = {1'b0, s_recall_ack_tag} < TRACKER_COUNT;
  wire ack_expected = ack_known && state_reg[s_recall_ack_tag] == SENT;
  wire ack_done = s_recall_ack_valid && ack_expected;
  wire ack_error = s_recall_ack_valid && !ack_expected;

  // Completion hand-off
  wire done_taken = done_valid_reg && m_done_ready;
  wire done_load = (!done_valid_reg || done_taken) && |done_vector;

  // Tracker states
  always @(posedge clk) begin
    if (!rst_n) begin
      for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
        state_reg[tracker] <= FREE;
      end
    end else begin
      for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
        case (state_reg[tracker])
          FREE: begin
            if (claim_valid && claim_tracker == tracker[TRACKER_W-1:0]) begin
              state_reg[tracker] <= SNAP;
            end
          end
          SNAP: begin
            state_reg[tracker] <= BLOCKED;
          end
          BLOCKED: begin
            if (!s_recall_blocked[tracker]) begin
              state_reg[tracker] <= DRAINING;
            end
          end
          DRAINING: begin
            if (passed_vector[tracker]) begin
              state_reg[tracker] <= READY;
            end
          end
          READY: begin
            if (offer_load && offer_index == tracker[TRACKER_W-1:0]) begin
              state_reg[tracker] <= OFFERED;
            end
          end
          OFFERED: begin
            if (offer_taken && offer_tracker_reg == tracker[TRACKER_W-1:0]) begin
              state_reg[tracker] <= link_up && !link_down ? SENT : READY;
            end
          end
          SENT: begin
            if (ack_done && s_recall_ack_tag == tracker[TRACKER_W-1:0]) begin
              state_reg[tracker] <= DONE;
            end else if (link_down) begin
              state_reg[tracker] <= READY;
            end
          end
          DONE: begin
            if (done_load && done_first == tracker[TRACKER_W-1:0]) begin
              state_reg[tracker] <= COMPLETING;
            end
          end
          COMPLETING: begin
            if (release_valid && release_tracker == tracker[TRACKER_W-1:0]) begin
              state_reg[tracker] <= FREE;
            end
          end
          default: begin
            state_reg[tracker] <= FREE;
          end
        endcase
      end
    end
  end

  // Tracker contents, loaded the cycle after the claim
  always @(posedge clk) begin
    if (start_valid) begin
      region_reg[start_tracker] <= start_region;
      mask_reg[start_tracker]   <= start_mask;
      way_reg[start_tracker]    <= start_way;
    end
  end

  // Answer marks, taken at the snapshot and again while the handler blocks
  always @(posedge clk) begin
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      if (state_reg[tracker] == SNAP ||
          (state_reg[tracker] == BLOCKED && s_recall_blocked[tracker])) begin
        dat_mark_reg[tracker]  <= dat_taken_next;
        rsp_mark_reg[tracker]  <= rsp_taken_next;
        dat_clear_reg[tracker] <= 1'b0;
        rsp_clear_reg[tracker] <= 1'b0;
      end else if (state_reg[tracker] == DRAINING) begin
        dat_clear_reg[tracker] <= dat_passed[tracker];
        rsp_clear_reg[tracker] <= rsp_passed[tracker];
      end
    end
  end

  // Counters, send and completion registers
  always @(posedge clk) begin
    if (!rst_n) begin
      dat_taken_reg   <= {ANSWER_W{1'b0}};
      rsp_taken_reg   <= {ANSWER_W{1'b0}};
      dat_sent_reg    <= {ANSWER_W{1'b0}};
      rsp_sent_reg    <= {ANSWER_W{1'b0}};
      offer_valid_reg <= 1'b0;
      done_valid_reg  <= 1'b0;
      busy_count_reg  <= {COUNT_W{1'b0}};
      ack_done_reg    <= 1'b0;
      ack_error_reg   <= 1'b0;
    end else begin
      dat_taken_reg <= dat_taken_next;
      rsp_taken_reg <= rsp_taken_next;
      dat_sent_reg  <= dat_sent_next;
      rsp_sent_reg  <= rsp_sent_next;
      ack_done_reg  <= ack_done;
      ack_error_reg <= ack_error;

      if (offer_load) begin
        offer_valid_reg <= 1'b1;
      end else if (offer_taken) begin
        offer_valid_reg <= 1'b0;
      end

      if (done_load) begin
        done_valid_reg <= 1'b1;
      end else if (done_taken) begin
        done_valid_reg <= 1'b0;
      end

      if (claim_valid && !release_valid) begin
        busy_count_reg <= busy_count_reg + 1'b1;
      end else if (release_valid && !claim_valid) begin
        busy_count_reg <= busy_count_reg - 1'b1;
      end
    end

    if (offer_load) begin
      offer_tracker_reg <= offer_index;
      offer_header_reg  <= offer_header;
    end

    if (done_load) begin
      done_tracker_reg <= done_first;
      done_set_reg     <= region_reg[done_first][SET_W-1:0];
      done_way_reg     <= way_reg[done_first];
    end
  end

  assign free_valid         = |free_vector;
  assign free_index         = free_first;
  assign m_recall_valid     = offer_valid_reg;
  assign m_recall_header    = offer_header_reg;
  assign m_done_valid       = done_valid_reg;
  assign m_done_tracker     = done_tracker_reg;
  assign m_done_set         = done_set_reg;
  assign m_done_way         = done_way_reg;
  assign done_pending       = |done_vector;
  assign busy_trackers      = ~free_vector;
  assign recalls_in_flight  = busy_count_reg;
  assign stat_recall_done   = ack_done_reg;
  assign evt_protocol_error = ack_error_reg;

endmodule
