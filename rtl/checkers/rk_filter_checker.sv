// Port rules of the remote filter, bound into rk_filter
`include "rk_defs.vh"

module rk_filter_checker #(
    parameter ENTRIES = `RK_FILTER_ENTRIES,
    parameter RECALL_TRACKERS = `RK_RECALL_TRACKERS
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_lookup_valid,
    input logic                             s_lookup_ready,
    input logic [      `RK_LINE_ADDR_W-1:0] s_lookup_line,
    input logic [      `RK_LOOKUP_ID_W-1:0] s_lookup_id,
    input logic                             m_lookup_valid,
    input logic [      `RK_LOOKUP_ID_W-1:0] m_lookup_id,
    input logic                             m_lookup_host_held,
    input logic                             s_hop_valid,
    input logic                             s_hop_ready,
    input logic [   `RK_HOST_TRACKER_W-1:0] s_hop_tracker,
    input logic [      `RK_LINE_ADDR_W-1:0] s_hop_line,
    input logic                             s_hop_write,
    input logic                             m_hop_valid,
    input logic [   `RK_HOST_TRACKER_W-1:0] m_hop_tracker,
    input logic [     `RK_HOP_RESULT_W-1:0] m_hop_result,
    input logic                             m_recall_valid,
    input logic                             m_recall_ready,
    input logic [           `RK_SLOT_W-1:0] m_recall_header,
    input logic                             s_recall_ack_valid,
    input logic                             s_drain_valid,
    input logic                             s_drain_ready,
    input logic [    `RK_REGION_ADDR_W-1:0] s_drain_first,
    input logic [      `RK_REGION_ADDR_W:0] s_drain_limit,
    input logic                             filter_trusted,
    input logic [        $clog2(ENTRIES):0] filter_valid_count,
    input logic [$clog2(RECALL_TRACKERS):0] recalls_in_flight,
    input logic                             evt_protocol_error
);

  // Fixed answer delay of lookups and host operations
  localparam ANSWER_DELAY = 4;

  logic lookup_take;
  logic hop_take;

  assign lookup_take = s_lookup_valid && s_lookup_ready;
  assign hop_take = s_hop_valid && s_hop_ready;

  // Handshakes
  rk_valid_ready_checker #(
      .WIDTH(`RK_LINE_ADDR_W + `RK_LOOKUP_ID_W)
  ) u_lookup (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_lookup_valid),
      .ready(s_lookup_ready),
      .data ({s_lookup_line, s_lookup_id})
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_HOST_TRACKER_W + `RK_LINE_ADDR_W + 1)
  ) u_hop (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_hop_valid),
      .ready(s_hop_ready),
      .data ({s_hop_tracker, s_hop_line, s_hop_write})
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_SLOT_W)
  ) u_recall (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_recall_valid),
      .ready(m_recall_ready),
      .data (m_recall_header)
  );

  rk_valid_ready_checker #(
      .WIDTH(2 * `RK_REGION_ADDR_W + 1)
  ) u_drain (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_drain_valid),
      .ready(s_drain_ready),
      .data ({s_drain_first, s_drain_limit})
  );

  // Readies come from registers, so they are judged from the second reset edge
  no_ready_in_reset :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !s_lookup_ready && !s_hop_ready && !s_drain_ready)
  else $error("a ready is asserted in reset");

  // Answers in request order at a fixed delay, within the lookup latency
  lookup_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lookup_take |-> ##ANSWER_DELAY m_lookup_valid && m_lookup_id == $past(
      s_lookup_id, ANSWER_DELAY
  ))
  else $error("lookup %0h not answered in order", $past(s_lookup_id, ANSWER_DELAY));

  lookup_asked :
  assert property (@(posedge clk) disable iff (!rst_n) m_lookup_valid |-> $past(
      lookup_take, ANSWER_DELAY
  ))
  else $error("lookup answer without a lookup");

  hop_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hop_take |-> ##ANSWER_DELAY m_hop_valid && m_hop_tracker == $past(
      s_hop_tracker, ANSWER_DELAY
  ))
  else
    $error(
        "host operation of tracker %0d not answered in order", $past(s_hop_tracker, ANSWER_DELAY)
    );

  hop_asked :
  assert property (@(posedge clk) disable iff (!rst_n) m_hop_valid |-> $past(
      hop_take, ANSWER_DELAY
  ))
  else $error("host operation result without an operation");

  write_never_parks :
  assert property (@(posedge clk) disable iff (!rst_n) m_hop_valid && $past(
      s_hop_write, ANSWER_DELAY
  ) |-> m_hop_result != `RK_HOP_PARKED)
  else $error("a MemWrite parked");

  insert_never_uncovered :
  assert property (@(posedge clk) disable iff (!rst_n) m_hop_valid && !$past(
      s_hop_write, ANSWER_DELAY
  ) |-> m_hop_result != `RK_HOP_UNCOVERED)
  else $error("an insert answered UNCOVERED");

  // Trust
  untrusted_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_lookup_valid && !$past(
      filter_trusted
  ) |-> m_lookup_host_held)
  else $error("lookup answered not held while untrusted");

  trust_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && filter_trusted |=> filter_trusted)
  else $error("filter lost trust without a reset");

  // Counts and errors
  valid_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(filter_valid_count) <= ENTRIES)
  else $error("%0d entries valid", filter_valid_count);

  recall_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(recalls_in_flight) <= RECALL_TRACKERS)
  else $error("%0d recalls in flight", recalls_in_flight);

  error_from_ack :
  assert property (@(posedge clk) disable iff (!rst_n) evt_protocol_error |-> $past(
      s_recall_ack_valid
  ))
  else $error("protocol error without a RecallAck");

  recall_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_recall_valid |-> m_recall_header[`RK_HDR_OPCODE] == `RK_OP_RECALL &&
      m_recall_header[`RK_HDR_MASK] != '0 && m_recall_header[34:32] == 3'b000)
  else $error("malformed Recall header %h", m_recall_header);

endmodule
