// Remote filter testbench top: one filter at the size set by the file list
`include "rk_defs.vh"

`ifndef RK_FILTER_TB_ENTRIES
`define RK_FILTER_TB_ENTRIES 8192
`endif

module rk_filter_tb (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic link_down,

    // GPU lookups
    input  logic                       s_lookup_valid,
    output logic                       s_lookup_ready,
    input  logic [`RK_LINE_ADDR_W-1:0] s_lookup_line,
    input  logic [`RK_LOOKUP_ID_W-1:0] s_lookup_id,
    output logic                       m_lookup_valid,
    output logic [`RK_LOOKUP_ID_W-1:0] m_lookup_id,
    output logic                       m_lookup_host_held,

    // Host operations from the handler
    input  logic                           s_hop_valid,
    output logic                           s_hop_ready,
    input  logic [ `RK_HOST_TRACKER_W-1:0] s_hop_tracker,
    input  logic [    `RK_LINE_ADDR_W-1:0] s_hop_line,
    input  logic                           s_hop_write,
    output logic                           m_hop_valid,
    output logic [ `RK_HOST_TRACKER_W-1:0] m_hop_tracker,
    output logic [   `RK_HOP_RESULT_W-1:0] m_hop_result,
    output logic                           m_wake_valid,
    output logic [                    9:0] m_wake_set,
    output logic                           m_snap_valid,
    output logic [   `RK_RECALL_TAG_W-1:0] m_snap_recall,
    output logic [  `RK_REGION_ADDR_W-1:0] m_snap_region,
    input  logic [`RK_RECALL_TRACKERS-1:0] s_recall_blocked,
    input  logic                           tx_dat_taken,
    input  logic                           tx_rsp_taken,
    input  logic [   `RK_SLOT_COUNT_W-1:0] tx_dat_sent,
    input  logic [   `RK_SLOT_COUNT_W-1:0] tx_rsp_sent,

    // Recall on SNP and its acknowledgement
    output logic                        m_recall_valid,
    input  logic                        m_recall_ready,
    output logic [      `RK_SLOT_W-1:0] m_recall_header,
    input  logic                        s_recall_ack_valid,
    input  logic [`RK_RECALL_TAG_W-1:0] s_recall_ack_tag,
    input  logic                        s_flush_done_valid,

    // Maintenance drain
    input  logic                         s_drain_valid,
    output logic                         s_drain_ready,
    input  logic [`RK_REGION_ADDR_W-1:0] s_drain_first,
    input  logic [  `RK_REGION_ADDR_W:0] s_drain_limit,
    output logic                         m_drain_done,

    // Status and statistics
    output logic        filter_trusted,
    output logic [13:0] filter_valid_count,
    output logic [ 5:0] recalls_in_flight,
    output logic        stat_recall,
    output logic        stat_recall_done,
    output logic        stat_victim_wait,
    output logic        stat_parked,
    output logic        evt_protocol_error
);

  localparam int SetW = $clog2(`RK_FILTER_TB_ENTRIES / `RK_FILTER_WAYS);

  localparam int CountW = $clog2(`RK_FILTER_TB_ENTRIES) + 1;

  logic [  SetW-1:0] wake_set;
  logic [CountW-1:0] valid_count;

  assign m_wake_set = 10'(wake_set);
  assign filter_valid_count = 14'(valid_count);

  rk_filter #(
      .ENTRIES        (`RK_FILTER_TB_ENTRIES),
      .HOST_TRACKERS  (`RK_HOST_TRACKERS),
      .RECALL_TRACKERS(`RK_RECALL_TRACKERS)
  ) u_filter (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (link_up),
      .link_down         (link_down),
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
      .m_wake_set        (wake_set),
      .m_snap_valid      (m_snap_valid),
      .m_snap_recall     (m_snap_recall),
      .m_snap_region     (m_snap_region),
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
      .s_flush_done_valid(s_flush_done_valid),
      .s_drain_valid     (s_drain_valid),
      .s_drain_ready     (s_drain_ready),
      .s_drain_first     (s_drain_first),
      .s_drain_limit     (s_drain_limit),
      .m_drain_done      (m_drain_done),
      .filter_trusted    (filter_trusted),
      .filter_valid_count(valid_count),
      .recalls_in_flight (recalls_in_flight),
      .stat_recall       (stat_recall),
      .stat_recall_done  (stat_recall_done),
      .stat_victim_wait  (stat_victim_wait),
      .stat_parked       (stat_parked),
      .evt_protocol_error(evt_protocol_error)
  );

endmodule
