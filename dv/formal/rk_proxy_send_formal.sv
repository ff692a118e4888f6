// Device-range proxy senders with a free tag table, link state and packer
`include "rk_defs.vh"

module rk_proxy_send_formal #(
    parameter TAGS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic link_down,

    input logic                      data_write_valid,
    input logic [               1:0] data_write_tag,
    input logic                      data_write_half,
    input logic [`RK_FAB_DATA_W-1:0] data_write_data,

    input logic                             req_pick_valid,
    input logic [                      1:0] req_pick_tag,
    input logic                             wrt_pick_valid,
    input logic [                      1:0] wrt_pick_tag,
    input logic [ TAGS*`RK_LINE_ADDR_W-1:0] tag_line,
    input logic [      TAGS*`RK_MASK_W-1:0] tag_mask,
    input logic [TAGS*`RK_PROXY_KIND_W-1:0] tag_kind,

    input logic m_req_ready,
    input logic m_wrt_ready
);

  localparam BEAT_W = `RK_SLOT_W + `RK_PAYLOAD_W + `RK_SLOT_COUNT_W + 1;

  logic                        m_req_valid;
  logic [      `RK_SLOT_W-1:0] m_req_header;
  logic                        m_wrt_valid;
  logic [      `RK_SLOT_W-1:0] m_wrt_header;
  logic [   `RK_PAYLOAD_W-1:0] m_wrt_data;
  logic [`RK_SLOT_COUNT_W-1:0] m_wrt_count;
  logic                        m_wrt_last;

  rk_proxy_send #(
      .TAGS(TAGS)
  ) u_send (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_up         (link_up),
      .link_down       (link_down),
      .data_write_valid(data_write_valid),
      .data_write_tag  (`RK_PROXY_TAG_W'(data_write_tag)),
      .data_write_half (data_write_half),
      .data_write_data (data_write_data),
      .req_pick_enable (),
      .req_pick_valid  (req_pick_valid),
      .req_pick_tag    (`RK_PROXY_TAG_W'(req_pick_tag)),
      .req_pick_grant  (TAGS'(1) << req_pick_tag),
      .wrt_pick_enable (),
      .wrt_pick_valid  (wrt_pick_valid),
      .wrt_pick_tag    (`RK_PROXY_TAG_W'(wrt_pick_tag)),
      .tag_line        (tag_line),
      .tag_mask        (tag_mask),
      .tag_kind        (tag_kind),
      .m_req_valid     (m_req_valid),
      .m_req_ready     (m_req_ready),
      .m_req_header    (m_req_header),
      .m_wrt_valid     (m_wrt_valid),
      .m_wrt_ready     (m_wrt_ready),
      .m_wrt_header    (m_wrt_header),
      .m_wrt_data      (m_wrt_data),
      .m_wrt_count     (m_wrt_count),
      .m_wrt_last      (m_wrt_last)
  );

  // Reset in the first cycle only
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // The link state changes at the edge that raises link_down, so link_up is
  // low in the link_down cycle and falls in no other. Every line of the tag
  // table carries the number of link downs so far in its lowest bit, which
  // tells a request picked before the last link down from one picked after it.
  logic generation_reg;
  logic link_up_last_reg;
  logic link_down_last_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generation_reg     <= 1'b0;
      link_up_last_reg   <= 1'b0;
      link_down_last_reg <= 1'b0;
    end else begin
      generation_reg     <= generation_reg ^ link_down;
      link_up_last_reg   <= link_up;
      link_down_last_reg <= link_down;
    end
  end

  always_comb begin
    assume (rst_n == started_reg);
    assume (!link_down || !link_up);
    assume (link_up || !link_up_last_reg || link_down);
    for (int tag = 0; tag < TAGS; tag++) begin
      assume (tag_line[tag*`RK_LINE_ADDR_W] == generation_reg);
    end
  end

  // Offers of the last cycle
  logic                       req_waiting_reg;
  logic [     `RK_SLOT_W-1:0] req_header_last_reg;
  logic                       wrt_waiting_reg;
  logic [         BEAT_W-1:0] wrt_beat_last_reg;
  logic                       wrt_open_reg;
  logic [     `RK_SLOT_W-1:0] wrt_packet_header_reg;
  logic                       stalled_down_reg;

  wire  [         BEAT_W-1:0] wrt_beat = {m_wrt_header, m_wrt_data, m_wrt_count, m_wrt_last};
  wire  [`RK_LINE_ADDR_W-1:0] req_line = m_req_header[`RK_HDR_LINE];
  wire  [`RK_LINE_ADDR_W-1:0] wrt_line = m_wrt_header[`RK_HDR_LINE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_waiting_reg  <= 1'b0;
      wrt_waiting_reg  <= 1'b0;
      wrt_open_reg     <= 1'b0;
      stalled_down_reg <= 1'b0;
    end else begin
      req_waiting_reg <= m_req_valid && !m_req_ready;
      wrt_waiting_reg <= m_wrt_valid && !m_wrt_ready;
      if (m_wrt_valid && m_wrt_ready) begin
        wrt_open_reg <= !m_wrt_last;
      end
      stalled_down_reg <= stalled_down_reg ||
          (!link_up && ((m_req_valid && !m_req_ready) || (m_wrt_valid && !m_wrt_ready)));
    end
  end

  always_ff @(posedge clk) begin
    req_header_last_reg <= m_req_header;
    wrt_beat_last_reg   <= wrt_beat;
    if (m_wrt_valid && m_wrt_ready && !wrt_open_reg) begin
      wrt_packet_header_reg <= m_wrt_header;
    end
  end

  always_comb begin
    if (rst_n) begin
      // An offer stays, with its payload, until it is taken
      req_held : assert (!req_waiting_reg || (m_req_valid && m_req_header == req_header_last_reg));
      wrt_held : assert (!wrt_waiting_reg || (m_wrt_valid && wrt_beat == wrt_beat_last_reg));

      // The second beat of a MemWrite follows its first at once
      wrt_second_follows :
      assert (!wrt_open_reg || (m_wrt_valid && m_wrt_last && m_wrt_header == wrt_packet_header_reg));

      // Nothing new is offered while the link is down
      req_none_new_while_down : assert (link_up || !m_req_valid || req_waiting_reg);
      wrt_none_new_while_down : assert (link_up || !m_wrt_valid || wrt_waiting_reg || wrt_open_reg);

      // A request picked before the last link down is never offered on an up
      // link, once the packer has taken every beat while the link was down.
      // The rest of a MemWrite caught mid-way is dropped by the packer.
      req_none_stale :
      assert (stalled_down_reg || !link_up || !m_req_valid || req_line[0] == generation_reg);
      wrt_none_stale :
      assert (stalled_down_reg || !link_up || !m_wrt_valid || wrt_open_reg ||
              wrt_line[0] == generation_reg);
    end
  end

`ifdef COVER
  // Reached: a beat kept across link_down, and the second beat of a MemWrite
  // whose first left in the link_down cycle
  always_comb begin
    if (rst_n) begin
      req_kept_at_link_down : cover (link_down && req_waiting_reg && m_req_valid);
      wrt_kept_at_link_down : cover (link_down && wrt_waiting_reg && m_wrt_valid && !m_wrt_last);
      wrt_second_after_link_down : cover (link_down_last_reg && wrt_open_reg && m_wrt_valid);
    end
  end
`endif

endmodule
