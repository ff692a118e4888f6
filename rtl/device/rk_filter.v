// Remote filter with recall trackers
//
// The filter records, per 1 KB region of GPU memory, which lines a host cache
// may hold. One set pipeline serves drain steps, recall completions, host
// operations, victim picks and GPU lookups in that order of priority, and a
// lookup may also take a cycle in which a drain step is held. 32 recall
// trackers evict victims from the host. The filter is untrusted, and every
// lookup answers host-held, from reset until DeviceFlushDone has arrived and
// the sets have been cleared.
`include "rk_defs.vh"

module rk_filter #(
    parameter ENTRIES = `RK_FILTER_ENTRIES,
    parameter HOST_TRACKERS = `RK_HOST_TRACKERS,
    parameter RECALL_TRACKERS = `RK_RECALL_TRACKERS,
    parameter SET_W = $clog2(ENTRIES / `RK_FILTER_WAYS)
) (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire link_down,

    // GPU L2 lookups
    input  wire                       s_lookup_valid,
    output wire                       s_lookup_ready,
    input  wire [`RK_LINE_ADDR_W-1:0] s_lookup_line,
    input  wire [`RK_LOOKUP_ID_W-1:0] s_lookup_id,
    output wire                       m_lookup_valid,
    output wire [`RK_LOOKUP_ID_W-1:0] m_lookup_id,
    output wire                       m_lookup_host_held,

    // Host operations from the handler
    input  wire                          s_hop_valid,
    output wire                          s_hop_ready,
    input  wire [`RK_HOST_TRACKER_W-1:0] s_hop_tracker,
    input  wire [   `RK_LINE_ADDR_W-1:0] s_hop_line,
    input  wire                          s_hop_write,
    output wire                          m_hop_valid,
    output wire [`RK_HOST_TRACKER_W-1:0] m_hop_tracker,
    output wire [  `RK_HOP_RESULT_W-1:0] m_hop_result,
    output wire                          m_wake_valid,
    output wire [             SET_W-1:0] m_wake_set,

    // Recall snapshot of answering trackers
    output wire                         m_snap_valid,
    output wire [ `RK_RECALL_TAG_W-1:0] m_snap_recall,
    output wire [`RK_REGION_ADDR_W-1:0] m_snap_region,
    input  wire [  RECALL_TRACKERS-1:0] s_recall_blocked,
    input  wire                         tx_dat_taken,
    input  wire                         tx_rsp_taken,
    input  wire [ `RK_SLOT_COUNT_W-1:0] tx_dat_sent,
    input  wire [ `RK_SLOT_COUNT_W-1:0] tx_rsp_sent,

    // Recall out on SNP, RecallAck and DeviceFlushDone in
    output wire                        m_recall_valid,
    input  wire                        m_recall_ready,
    output wire [      `RK_SLOT_W-1:0] m_recall_header,
    input  wire                        s_recall_ack_valid,
    input  wire [`RK_RECALL_TAG_W-1:0] s_recall_ack_tag,
    input  wire                        s_flush_done_valid,

    // Maintenance drain
    input  wire                         s_drain_valid,
    output wire                         s_drain_ready,
    input  wire [`RK_REGION_ADDR_W-1:0] s_drain_first,
    input  wire [  `RK_REGION_ADDR_W:0] s_drain_limit,
    output wire                         m_drain_done,

    // Status and statistics
    output wire                             filter_trusted,
    output wire [        $clog2(ENTRIES):0] filter_valid_count,
    output wire [$clog2(RECALL_TRACKERS):0] recalls_in_flight,
    output wire                             stat_recall,
    output wire                             stat_recall_done,
    output wire                             stat_victim_wait,
    output wire                             stat_parked,
    output wire                             evt_protocol_error
);

  localparam TAG_W = `RK_REGION_ADDR_W - SET_W;
  localparam TRACKER_W = `RK_RECALL_TAG_W;
  localparam COUNT_W = $clog2(ENTRIES) + 1;

  // Trust
  reg trusted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      trusted_reg <= 1'b0;
    end else if (s_flush_done_valid) begin
      trusted_reg <= 1'b1;
    end
  end

  // Lookups use the filter only once its sets are cleared
  wire                         init_busy;
  wire                         trusted = trusted_reg && !init_busy;

  // Pipeline and recall trackers
  wire                         done_valid;
  wire                         done_ready;
  wire [        TRACKER_W-1:0] done_tracker;
  wire [            SET_W-1:0] done_set;
  wire [                  2:0] done_way;
  wire                         done_pending;
  wire                         tracker_free;
  wire [        TRACKER_W-1:0] tracker_free_index;
  wire                         claim_valid;
  wire [        TRACKER_W-1:0] claim_tracker;
  wire                         release_valid;
  wire [        TRACKER_W-1:0] release_tracker;
  wire                         start_valid;
  wire [        TRACKER_W-1:0] start_tracker;
  wire [            SET_W-1:0] start_set;
  wire [                  2:0] start_way;
  wire [`RK_REGION_ADDR_W-1:0] start_region;
  wire [       `RK_MASK_W-1:0] start_mask;
  wire                         walk_valid;
  wire                         walk_ready;
  wire [            SET_W-1:0] walk_set;
  wire [              TAG_W:0] walk_low;
  wire [            TAG_W+1:0] walk_high;
  wire                         walk_result_valid;
  wire [  `RK_FILTER_WAYS-1:0] walk_ways;
  wire [  `RK_FILTER_WAYS-1:0] walk_result_ways;
  wire [  RECALL_TRACKERS-1:0] busy_trackers;
  wire                         inserted;
  wire                         freed;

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
      .m_wake_valid      (m_wake_valid),
      .m_wake_set        (m_wake_set),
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
      .inserted          (inserted),
      .freed             (freed),
      .stat_victim_wait  (stat_victim_wait),
      .stat_parked       (stat_parked),
      .init_busy         (init_busy)
  );

  rk_recall_table #(
      .TRACKERS (RECALL_TRACKERS),
      .SET_W    (SET_W),
      .TRACKER_W(TRACKER_W)
  ) u_recalls (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (link_up),
      .link_down         (link_down),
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
      .tx_dat_taken      (tx_dat_taken),
      .tx_rsp_taken      (tx_rsp_taken),
      .tx_dat_sent       (tx_dat_sent),
      .tx_rsp_sent       (tx_rsp_sent),
      .m_recall_valid    (m_recall_valid),
      .m_recall_ready    (m_recall_ready),
      .m_recall_header   (m_recall_header),
      .s_recall_ack_valid(s_recall_ack_valid),
      .s_recall_ack_tag  (s_recall_ack_tag),
      .m_done_valid      (done_valid),
      .m_done_ready      (done_ready),
      .m_done_tracker    (done_tracker),
      .m_done_set        (done_set),
      .m_done_way        (done_way),
      .done_pending      (done_pending),
      .busy_trackers     (busy_trackers),
      .recalls_in_flight (recalls_in_flight),
      .stat_recall_done  (stat_recall_done),
      .evt_protocol_error(evt_protocol_error)
  );

  rk_filter_walk #(
      .ENTRIES (ENTRIES),
      .TRACKERS(RECALL_TRACKERS),
      .SET_W   (SET_W),
      .TAG_W   (TAG_W)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_drain_valid    (s_drain_valid),
      .s_drain_ready    (s_drain_ready),
      .s_drain_first    (s_drain_first),
      .s_drain_limit    (s_drain_limit),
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

  // Entries valid or recalling
  reg [COUNT_W-1:0] valid_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_count_reg <= {COUNT_W{1'b0}};
    end else if (inserted && !freed) begin
      valid_count_reg <= valid_count_reg + 1'b1;
    end else if (freed && !inserted) begin
      valid_count_reg <= valid_count_reg - 1'b1;
    end
  end

  assign m_snap_valid       = start_valid;
  assign m_snap_recall      = start_tracker;
  assign m_snap_region      = start_region;
  assign filter_trusted     = trusted;
  assign filter_valid_count = valid_count_reg;
  assign stat_recall        = start_valid;

  wire unused_ok = &{1'b0, start_set, HOST_TRACKERS[0]};

endmodule
