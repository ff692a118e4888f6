// Checkers of the packer, unpacker and receive buffers
`include "rk_defs.vh"
bind rk_packer rk_packer_checker u_packer_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_up          (link_up),
    .advance          (advance),
    .wrt_valid        (s_wrt_valid),
    .wrt_ready        (s_wrt_ready),
    .wrt_header       (s_wrt_header),
    .wrt_count        (s_wrt_count),
    .wrt_last         (s_wrt_last),
    .dat_valid        (s_dat_valid),
    .dat_ready        (s_dat_ready),
    .dat_header       (s_dat_header),
    .dat_count        (s_dat_count),
    .dat_last         (s_dat_last),
    .flit_valid       (m_flit_valid),
    .flit_ready       (m_flit_ready),
    .flit_payload     (m_flit_payload),
    .flit_kinds       (m_flit_kinds),
    .req_valid        (s_req_valid),
    .req_ready        (s_req_ready),
    .req_header       (s_req_header),
    .snp_valid        (s_snp_valid),
    .snp_ready        (s_snp_ready),
    .snp_header       (s_snp_header),
    .rsp_valid        (s_rsp_valid),
    .rsp_ready        (s_rsp_ready),
    .rsp_header       (s_rsp_header),
    .kinds_next       (flit_kinds_next),
    .credit_count     (credit_count),
    .credit_take      (credit_take),
    .credit_init      (rx_credit_init),
    .credit_init_value(rx_credit_init_value)
);

bind rk_packer_header_queue rk_packer_queue_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_queue_checker (
    .clk          (clk),
    .rst_n        (rst_n && !flush),
    .push         (push),
    .advance      (advance),
    .held_count   (held_count_reg),
    .pending_count(pending_count_reg),
    .issued_count (issued_count_reg),
    .removed      (selected)
);

bind rk_packer_data_queue rk_packer_queue_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_queue_checker (
    .clk          (clk),
    .rst_n        (rst_n && !flush),
    .push         (push),
    .advance      (advance),
    .held_count   (held_count_reg),
    .pending_count(pending_count_reg),
    .issued_count (issued_count_reg),
    .removed      (popped)
);

bind rk_unpacker rk_unpacker_checker u_unpacker_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .rx_flit_valid  (rx_flit_valid),
    .rx_flit_payload(rx_flit_payload),
    .rx_flit_kinds  (rx_flit_kinds)
);

bind rk_rx_slot_queue rk_rx_slot_queue_checker #(
    .DEPTH      (DEPTH),
    .STAGE_DEPTH(STAGE_DEPTH)
) u_slot_queue_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .ram_write    (ram_write),
    .in_count     (in_count),
    .ram_count    (ram_count_reg),
    .stage_count  (stage_count_reg),
    .landing_count(landing_count_reg),
    .push_count   (push_count),
    .pop_count    (pop_count)
);

bind rk_rx_header_buffer rk_rx_buffer_checker #(
    .DEPTH (DEPTH),
    .BEAT_W(`RK_SLOT_W)
) u_buffer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .in_count     (in_count),
    .release_count(release_count),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_beat       (m_header),
    .m_count      (3'd1)
);

bind rk_rx_data_buffer rk_rx_buffer_checker #(
    .DEPTH (DEPTH),
    .BEAT_W(`RK_SLOT_W + `RK_PAYLOAD_W + `RK_SLOT_COUNT_W + 1)
) u_buffer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .in_count     (in_count),
    .release_count(release_count),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_beat       ({m_header, m_data, m_count, m_last}),
    .m_count      (m_count)
);
