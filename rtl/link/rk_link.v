// Link layer: transmitter and receiver of one link port
`include "rk_defs.vh"

module rk_link #(
    parameter REQ_RX_DEPTH = `RK_RX_DEPTH_REQ,
    parameter WRT_RX_DEPTH = `RK_RX_DEPTH_WRT,
    parameter SNP_RX_DEPTH = `RK_RX_DEPTH_SNP,
    parameter RSP_RX_DEPTH = `RK_RX_DEPTH_RSP,
    parameter DAT_RX_DEPTH = `RK_RX_DEPTH_DAT,
    parameter REPLAY_DEPTH = `RK_REPLAY_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // PHY
    output wire [`RK_FLIT_W-1:0] m_phy_flit,
    output wire                  m_phy_valid,
    input  wire [`RK_FLIT_W-1:0] s_phy_flit,
    input  wire                  s_phy_valid,

    // Packer
    input  wire                     s_flit_valid,
    output wire                     s_flit_ready,
    input  wire [`RK_PAYLOAD_W-1:0] s_flit_payload,
    input  wire [  `RK_KINDS_W-1:0] s_flit_kinds,

    // Unpacker and receive buffers
    output wire                                     rx_flit_valid,
    output wire [                `RK_PAYLOAD_W-1:0] rx_flit_payload,
    output wire [                  `RK_KINDS_W-1:0] rx_flit_kinds,
    output wire                                     rx_credit_valid,
    output wire [`RK_CHANNELS*`RK_CRD_RETURN_W-1:0] rx_credit_return,
    output wire                                     rx_credit_init,
    output wire [  `RK_CHANNELS*`RK_INIT_CRD_W-1:0] rx_credit_init_value,
    input  wire [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] rx_release,

    // Link state
    output wire link_up,
    output wire link_down,

    // Statistics
    output wire                        stat_flit_tx,
    output wire [`RK_SLOT_COUNT_W-1:0] stat_slots_tx,
    output wire [`RK_SLOT_COUNT_W-1:0] stat_data_slots_tx,
    output wire                        stat_flit_rx,
    output wire                        stat_crc_error,
    output wire [       `RK_SEQ_W-1:0] stat_crc_seq,
    output wire                        stat_replay
);

  wire [`RK_LINK_STATE_W-1:0] link_state;
  wire                        ack_valid;
  wire [       `RK_SEQ_W-1:0] ack_seq;
  wire                        replay_request;
  wire [       `RK_SEQ_W-1:0] replay_seq;
  wire                        peer_ack_valid;
  wire [       `RK_SEQ_W-1:0] peer_ack_seq;
  wire                        peer_replay_valid;
  wire [       `RK_SEQ_W-1:0] peer_replay_seq;

  rk_link_rx u_rx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_phy_flit          (s_phy_flit),
      .s_phy_valid         (s_phy_valid),
      .rx_flit_valid       (rx_flit_valid),
      .rx_flit_payload     (rx_flit_payload),
      .rx_flit_kinds       (rx_flit_kinds),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_return    (rx_credit_return),
      .rx_credit_init      (rx_credit_init),
      .rx_credit_init_value(rx_credit_init_value),
      .link_up             (link_up),
      .link_down           (link_down),
      .link_state          (link_state),
      .ack_valid           (ack_valid),
      .ack_seq             (ack_seq),
      .replay_request      (replay_request),
      .replay_seq          (replay_seq),
      .peer_ack_valid      (peer_ack_valid),
      .peer_ack_seq        (peer_ack_seq),
      .peer_replay_valid   (peer_replay_valid),
      .peer_replay_seq     (peer_replay_seq),
      .stat_flit_rx        (stat_flit_rx),
      .stat_crc_error      (stat_crc_error)
  );

  rk_link_tx #(
      .REQ_RX_DEPTH(REQ_RX_DEPTH),
      .WRT_RX_DEPTH(WRT_RX_DEPTH),
      .SNP_RX_DEPTH(SNP_RX_DEPTH),
      .RSP_RX_DEPTH(RSP_RX_DEPTH),
      .DAT_RX_DEPTH(DAT_RX_DEPTH),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_flit_valid      (s_flit_valid),
      .s_flit_ready      (s_flit_ready),
      .s_flit_payload    (s_flit_payload),
      .s_flit_kinds      (s_flit_kinds),
      .rx_release        (rx_release),
      .link_up           (link_up),
      .just_reset        (link_state == `RK_LINK_TRAIN),
      .ack_valid         (ack_valid),
      .ack_seq           (ack_seq),
      .replay_request    (replay_request),
      .replay_seq        (replay_seq),
      .peer_ack_valid    (peer_ack_valid),
      .peer_ack_seq      (peer_ack_seq),
      .peer_replay_valid (peer_replay_valid),
      .peer_replay_seq   (peer_replay_seq),
      .m_phy_flit        (m_phy_flit),
      .m_phy_valid       (m_phy_valid),
      .stat_flit_tx      (stat_flit_tx),
      .stat_slots_tx     (stat_slots_tx),
      .stat_data_slots_tx(stat_data_slots_tx),
      .stat_replay       (stat_replay)
  );

  assign stat_crc_seq = replay_seq;

endmodule
