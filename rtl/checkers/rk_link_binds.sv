// Checkers of the link layer
`include "rk_defs.vh"
bind rk_link_tx rk_link_tx_checker #(
    .REPLAY_DEPTH(REPLAY_DEPTH),
    .COUNT_W     (COUNT_W)
) u_link_tx_checker (
    .clk(clk),
    .rst_n(rst_n),
    .link_up(link_up),
    .flit_ready(s_flit_ready),
    .accept_new(accept_new),
    .replay_active_reg(replay_active_reg),
    .read_valid_reg(read_valid_reg),
    .stage_new_reg(stage_new_reg),
    .read_issue(read_issue),
    .next_seq_reg(next_seq_reg),
    .write_slot_reg(write_slot_reg),
    .replay_seq_reg(replay_seq_reg),
    .replay_slot_reg(replay_slot_reg),
    .ram_rdata(ram_rdata),
    .stage_word_reg(stage_word_reg),
    .stage_payload_reg(stage_payload_reg),
    .tail_seq_reg(tail_seq_reg),
    .occupancy_reg(occupancy_reg),
    .m_phy_valid(m_phy_valid),
    .rx_release(rx_release),
    .credit_take(credit_take),
    .credit_counts({
      g_channel[`RK_CH_DAT].count_reg,
      g_channel[`RK_CH_RSP].count_reg,
      g_channel[`RK_CH_SNP].count_reg,
      g_channel[`RK_CH_WRT].count_reg,
      g_channel[`RK_CH_REQ].count_reg
    })
);

// The packer may withdraw its flit when the link goes down, so the handshake
// is checked only while the link is up.
bind rk_link_tx rk_valid_ready_checker #(
    .WIDTH(`RK_PAYLOAD_W + `RK_KINDS_W)
) u_flit_checker (
    .clk  (clk),
    .rst_n(rst_n && link_up),
    .valid(s_flit_valid),
    .ready(s_flit_ready),
    .data ({s_flit_kinds, s_flit_payload})
);

bind rk_link_rx rk_link_rx_checker #(
    .REPLAY_TIMEOUT(REPLAY_TIMEOUT),
    .QUIET         (QUIET)
) u_link_rx_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_phy_valid        (s_phy_valid),
    .flit_valid_reg     (flit_valid_reg),
    .state_reg          (state_reg),
    .link_up            (link_up),
    .link_down          (link_down),
    .init_good          (init_good),
    .counters_clear     (counters_clear),
    .deliver            (deliver),
    .word_seq           (word_seq),
    .rx_flit_valid      (rx_flit_valid),
    .rx_credit_valid    (rx_credit_valid),
    .rx_credit_init     (rx_credit_init),
    .peer_ack_valid     (peer_ack_valid),
    .peer_replay_valid  (peer_replay_valid),
    .stat_crc_error     (stat_crc_error),
    .error_pending_reg  (error_pending_reg),
    .request_pending_reg(request_pending_reg),
    .request_sent       (request_sent),
    .wait_over          (wait_over),
    .timer_reg          (timer_reg)
);
