// Remote filter with recall trackers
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
    input  wire [                  1:0] tx_answers_taken,
    input  wire [                  2:0] tx_answers_sent,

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

  // Placeholder: every line host-held, every insert granted, no recall
  reg                          lookup_valid_reg;
  reg [   `RK_LOOKUP_ID_W-1:0] lookup_id_reg;
  reg                          hop_valid_reg;
  reg [`RK_HOST_TRACKER_W-1:0] hop_tracker_reg;
  reg [  `RK_HOP_RESULT_W-1:0] hop_result_reg;
  reg                          drain_done_reg;
  reg                          trusted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
      hop_valid_reg    <= 1'b0;
      drain_done_reg   <= 1'b0;
      trusted_reg      <= 1'b0;
    end else begin
      lookup_valid_reg <= s_lookup_valid;
      hop_valid_reg    <= s_hop_valid;
      drain_done_reg   <= s_drain_valid;
      trusted_reg      <= trusted_reg | s_flush_done_valid;
    end
    lookup_id_reg   <= s_lookup_id;
    hop_tracker_reg <= s_hop_tracker;
    hop_result_reg  <= `RK_HOP_GRANTED;
  end

  assign s_lookup_ready     = rst_n;
  assign m_lookup_valid     = lookup_valid_reg;
  assign m_lookup_id        = lookup_id_reg;
  assign m_lookup_host_held = 1'b1;
  assign s_hop_ready        = rst_n;
  assign m_hop_valid        = hop_valid_reg;
  assign m_hop_tracker      = hop_tracker_reg;
  assign m_hop_result       = hop_result_reg;
  assign m_wake_valid       = 1'b0;
  assign m_wake_set         = {SET_W{1'b0}};
  assign m_snap_valid       = 1'b0;
  assign m_snap_recall      = {`RK_RECALL_TAG_W{1'b0}};
  assign m_snap_region      = {`RK_REGION_ADDR_W{1'b0}};
  assign m_recall_valid     = 1'b0;
  assign m_recall_header    = {`RK_SLOT_W{1'b0}};
  assign s_drain_ready      = rst_n;
  assign m_drain_done       = drain_done_reg;
  assign filter_trusted     = trusted_reg;
  assign filter_valid_count = {($clog2(ENTRIES) + 1) {1'b0}};
  assign recalls_in_flight  = {($clog2(RECALL_TRACKERS) + 1) {1'b0}};
  assign stat_recall        = 1'b0;
  assign stat_recall_done   = 1'b0;
  assign stat_victim_wait   = 1'b0;
  assign stat_parked        = 1'b0;
  assign evt_protocol_error = 1'b0;

  wire unused_ok = &{1'b0, link_up, link_down, s_lookup_line, s_hop_line, s_hop_write,
                  s_recall_blocked, tx_answers_taken, tx_answers_sent, m_recall_ready,
                  s_recall_ack_valid, s_recall_ack_tag, s_drain_first, s_drain_limit,
                  HOST_TRACKERS[0]};

endmodule
