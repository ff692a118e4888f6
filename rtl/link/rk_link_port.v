// Link port: link layer, packer, unpacker and receive buffers
`include "rk_defs.vh"

module rk_link_port #(
    parameter REQ_RX_DEPTH = `RK_RX_DEPTH_REQ,
    parameter WRT_RX_DEPTH = `RK_RX_DEPTH_WRT,
    parameter SNP_RX_DEPTH = `RK_RX_DEPTH_SNP,
    parameter RSP_RX_DEPTH = `RK_RX_DEPTH_RSP,
    parameter DAT_RX_DEPTH = `RK_RX_DEPTH_DAT,
    parameter REPLAY_DEPTH = `RK_REPLAY_DEPTH
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // PHY
    output wire [      `RK_FLIT_W-1:0] m_phy_flit,
    output wire                        m_phy_valid,
    input  wire [      `RK_FLIT_W-1:0] s_phy_flit,
    input  wire                        s_phy_valid,
    // Transmit channels
    input  wire                        s_req_valid,
    output wire                        s_req_ready,
    input  wire [      `RK_SLOT_W-1:0] s_req_header,
    input  wire                        s_snp_valid,
    output wire                        s_snp_ready,
    input  wire [      `RK_SLOT_W-1:0] s_snp_header,
    input  wire                        s_rsp_valid,
    output wire                        s_rsp_ready,
    input  wire [      `RK_SLOT_W-1:0] s_rsp_header,
    input  wire                        s_wrt_valid,
    output wire                        s_wrt_ready,
    input  wire [      `RK_SLOT_W-1:0] s_wrt_header,
    input  wire [   `RK_PAYLOAD_W-1:0] s_wrt_data,
    input  wire [`RK_SLOT_COUNT_W-1:0] s_wrt_count,
    input  wire                        s_wrt_last,
    input  wire                        s_dat_valid,
    output wire                        s_dat_ready,
    input  wire [      `RK_SLOT_W-1:0] s_dat_header,
    input  wire [   `RK_PAYLOAD_W-1:0] s_dat_data,
    input  wire [`RK_SLOT_COUNT_W-1:0] s_dat_count,
    input  wire                        s_dat_last,
    // Receive channels
    output wire                        m_req_valid,
    input  wire                        m_req_ready,
    output wire [      `RK_SLOT_W-1:0] m_req_header,
    output wire                        m_snp_valid,
    input  wire                        m_snp_ready,
    output wire [      `RK_SLOT_W-1:0] m_snp_header,
    output wire                        m_rsp_valid,
    input  wire                        m_rsp_ready,
    output wire [      `RK_SLOT_W-1:0] m_rsp_header,
    output wire                        m_wrt_valid,
    input  wire                        m_wrt_ready,
    output wire [      `RK_SLOT_W-1:0] m_wrt_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_wrt_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_wrt_count,
    output wire                        m_wrt_last,
    output wire                        m_dat_valid,
    input  wire                        m_dat_ready,
    output wire [      `RK_SLOT_W-1:0] m_dat_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_dat_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_dat_count,
    output wire                        m_dat_last,
    // Link state
    output wire                        link_up,
    output wire                        link_down,
    // Statistics
    output wire                        stat_flit_tx,
    output wire [`RK_SLOT_COUNT_W-1:0] stat_slots_tx,
    output wire [`RK_SLOT_COUNT_W-1:0] stat_data_slots_tx,
    output wire                        stat_flit_rx,
    output wire                        stat_crc_error,
    output wire [       `RK_SEQ_W-1:0] stat_crc_seq,
    output wire                        stat_replay,
    output wire                        stat_idle_tx,
    output wire [`RK_SLOT_COUNT_W-1:0] stat_slots_rx,
    output wire [`RK_SLOT_COUNT_W-1:0] stat_data_slots_rx,

    // Packet headers per channel in each new flit sent and each good in-order flit received
    output wire [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] stat_tx_headers,
    output wire [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] stat_rx_headers
);

  localparam CHANNELS = `RK_CHANNELS;

  wire                                 flit_tx_valid;
  wire                                 flit_tx_ready;
  wire [            `RK_PAYLOAD_W-1:0] flit_tx_payload;
  wire [              `RK_KINDS_W-1:0] flit_tx_kinds;
  wire                                 rx_flit_valid;
  wire [            `RK_PAYLOAD_W-1:0] rx_flit_payload;
  wire [              `RK_KINDS_W-1:0] rx_flit_kinds;
  wire                                 rx_credit_valid;
  wire [CHANNELS*`RK_CRD_RETURN_W-1:0] rx_credit_return;
  wire                                 rx_credit_init;
  wire [  CHANNELS*`RK_INIT_CRD_W-1:0] rx_credit_init_value;
  wire [CHANNELS*`RK_SLOT_COUNT_W-1:0] rx_release;
  wire [CHANNELS*`RK_SLOT_COUNT_W-1:0] channel_count;
  wire [   CHANNELS*`RK_PAYLOAD_W-1:0] channel_slots;

  rk_link #(
      .REQ_RX_DEPTH(REQ_RX_DEPTH),
      .WRT_RX_DEPTH(WRT_RX_DEPTH),
      .SNP_RX_DEPTH(SNP_RX_DEPTH),
      .RSP_RX_DEPTH(RSP_RX_DEPTH),
      .DAT_RX_DEPTH(DAT_RX_DEPTH),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_link (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_phy_flit          (m_phy_flit),
      .m_phy_valid         (m_phy_valid),
      .s_phy_flit          (s_phy_flit),
      .s_phy_valid         (s_phy_valid),
      .s_flit_valid        (flit_tx_valid),
      .s_flit_ready        (flit_tx_ready),
      .s_flit_payload      (flit_tx_payload),
      .s_flit_kinds        (flit_tx_kinds),
      .rx_flit_valid       (rx_flit_valid),
      .rx_flit_payload     (rx_flit_payload),
      .rx_flit_kinds       (rx_flit_kinds),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_return    (rx_credit_return),
      .rx_credit_init      (rx_credit_init),
      .rx_credit_init_value(rx_credit_init_value),
      .rx_release          (rx_release),
      .link_up             (link_up),
      .link_down           (link_down),
      .stat_flit_tx        (stat_flit_tx),
      .stat_slots_tx       (stat_slots_tx),
      .stat_data_slots_tx  (stat_data_slots_tx),
      .stat_flit_rx        (stat_flit_rx),
      .stat_crc_error      (stat_crc_error),
      .stat_crc_seq        (stat_crc_seq),
      .stat_replay         (stat_replay)
  );

  // Transmit
  rk_packer u_packer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_up             (link_up),
      .s_req_valid         (s_req_valid),
      .s_req_ready         (s_req_ready),
      .s_req_header        (s_req_header),
      .s_snp_valid         (s_snp_valid),
      .s_snp_ready         (s_snp_ready),
      .s_snp_header        (s_snp_header),
      .s_rsp_valid         (s_rsp_valid),
      .s_rsp_ready         (s_rsp_ready),
      .s_rsp_header        (s_rsp_header),
      .s_wrt_valid         (s_wrt_valid),
      .s_wrt_ready         (s_wrt_ready),
      .s_wrt_header        (s_wrt_header),
      .s_wrt_data          (s_wrt_data),
      .s_wrt_count         (s_wrt_count),
      .s_wrt_last          (s_wrt_last),
      .s_dat_valid         (s_dat_valid),
      .s_dat_ready         (s_dat_ready),
      .s_dat_header        (s_dat_header),
      .s_dat_data          (s_dat_data),
      .s_dat_count         (s_dat_count),
      .s_dat_last          (s_dat_last),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_return    (rx_credit_return),
      .rx_credit_init      (rx_credit_init),
      .rx_credit_init_value(rx_credit_init_value),
      .m_flit_valid        (flit_tx_valid),
      .m_flit_ready        (flit_tx_ready),
      .m_flit_payload      (flit_tx_payload),
      .m_flit_kinds        (flit_tx_kinds)
  );

  // Receive
  rk_unpacker u_unpacker (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (link_down),
      .rx_flit_valid  (rx_flit_valid),
      .rx_flit_payload(rx_flit_payload),
      .rx_flit_kinds  (rx_flit_kinds),
      .channel_count  (channel_count),
      .channel_slots  (channel_slots)
  );

  rk_rx_header_buffer #(
      .DEPTH(REQ_RX_DEPTH)
  ) u_req_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (link_down),
      .in_count     (channel_count[`RK_CH_REQ*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W]),
      .in_slots     (channel_slots[`RK_CH_REQ*`RK_PAYLOAD_W+:`RK_PAYLOAD_W]),
      .m_valid      (m_req_valid),
      .m_ready      (m_req_ready),
      .m_header     (m_req_header),
      .release_count(rx_release[`RK_CH_REQ*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W])
  );

  rk_rx_header_buffer #(
      .DEPTH(SNP_RX_DEPTH)
  ) u_snp_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (link_down),
      .in_count     (channel_count[`RK_CH_SNP*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W]),
      .in_slots     (channel_slots[`RK_CH_SNP*`RK_PAYLOAD_W+:`RK_PAYLOAD_W]),
      .m_valid      (m_snp_valid),
      .m_ready      (m_snp_ready),
      .m_header     (m_snp_header),
      .release_count(rx_release[`RK_CH_SNP*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W])
  );

  // Neither agent reads an RSP header above its TAG field
  rk_rx_header_buffer #(
      .DEPTH  (RSP_RX_DEPTH),
      .FIELD_W(`RK_RSP_FIELD_W)
  ) u_rsp_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (link_down),
      .in_count     (channel_count[`RK_CH_RSP*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W]),
      .in_slots     (channel_slots[`RK_CH_RSP*`RK_PAYLOAD_W+:`RK_PAYLOAD_W]),
      .m_valid      (m_rsp_valid),
      .m_ready      (m_rsp_ready),
      .m_header     (m_rsp_header),
      .release_count(rx_release[`RK_CH_RSP*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W])
  );

  rk_rx_data_buffer #(
      .DEPTH(WRT_RX_DEPTH)
  ) u_wrt_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (link_down),
      .in_count     (channel_count[`RK_CH_WRT*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W]),
      .in_slots     (channel_slots[`RK_CH_WRT*`RK_PAYLOAD_W+:`RK_PAYLOAD_W]),
      .m_valid      (m_wrt_valid),
      .m_ready      (m_wrt_ready),
      .m_header     (m_wrt_header),
      .m_data       (m_wrt_data),
      .m_count      (m_wrt_count),
      .m_last       (m_wrt_last),
      .release_count(rx_release[`RK_CH_WRT*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W])
  );

  rk_rx_data_buffer #(
      .DEPTH(DAT_RX_DEPTH)
  ) u_dat_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (link_down),
      .in_count     (channel_count[`RK_CH_DAT*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W]),
      .in_slots     (channel_slots[`RK_CH_DAT*`RK_PAYLOAD_W+:`RK_PAYLOAD_W]),
      .m_valid      (m_dat_valid),
      .m_ready      (m_dat_ready),
      .m_header     (m_dat_header),
      .m_data       (m_dat_data),
      .m_count      (m_dat_count),
      .m_last       (m_dat_last),
      .release_count(rx_release[`RK_CH_DAT*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W])
  );

  // Header and slot counts by kind
  reg     [CHANNELS*`RK_SLOT_COUNT_W-1:0] tx_headers;
  reg     [CHANNELS*`RK_SLOT_COUNT_W-1:0] rx_headers;
  reg     [         `RK_SLOT_COUNT_W-1:0] rx_slots;
  reg     [         `RK_SLOT_COUNT_W-1:0] rx_data_slots;
  reg     [               `RK_KIND_W-1:0] header_kind;
  integer                                 slot;
  integer                                 channel;

  always @(*) begin
    tx_headers    = {CHANNELS * `RK_SLOT_COUNT_W{1'b0}};
    rx_headers    = {CHANNELS * `RK_SLOT_COUNT_W{1'b0}};
    rx_slots      = {`RK_SLOT_COUNT_W{1'b0}};
    rx_data_slots = {`RK_SLOT_COUNT_W{1'b0}};
    header_kind   = `RK_KIND_EMPTY;
    for (slot = 0; slot < `RK_SLOTS; slot = slot + 1) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        // Channel c carries header kind c + 1
        header_kind = channel[`RK_KIND_W-1:0] + 1'b1;
        if (flit_tx_valid && flit_tx_ready &&
            flit_tx_kinds[slot*`RK_KIND_W+:`RK_KIND_W] == header_kind) begin
          tx_headers[channel*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W] =
              tx_headers[channel*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W] + 1'b1;
        end
        if (rx_flit_valid && rx_flit_kinds[slot*`RK_KIND_W+:`RK_KIND_W] == header_kind) begin
          rx_headers[channel*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W] =
              rx_headers[channel*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W] + 1'b1;
        end
      end
      if (rx_flit_valid && rx_flit_kinds[slot*`RK_KIND_W+:`RK_KIND_W] != `RK_KIND_EMPTY) begin
        rx_slots = rx_slots + 1'b1;
      end
      if (rx_flit_valid && rx_flit_kinds[slot*`RK_KIND_W+:`RK_KIND_W] == `RK_KIND_DATA) begin
        rx_data_slots = rx_data_slots + 1'b1;
      end
    end
  end

  assign stat_tx_headers = tx_headers;
  assign stat_rx_headers = rx_headers;
  assign stat_slots_rx = rx_slots;
  assign stat_data_slots_rx = rx_data_slots;

  // An idle flit is one sent while the link is up that is neither sequenced nor INIT
  assign stat_idle_tx = m_phy_valid && link_up &&
      !m_phy_flit[`RK_PAYLOAD_W+`RK_LW_SEQUENCED] && !m_phy_flit[`RK_PAYLOAD_W+`RK_LW_INIT];

endmodule
