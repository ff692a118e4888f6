// Checkers of the remote filter
bind rk_filter rk_filter_checker #(
    .ENTRIES        (ENTRIES),
    .RECALL_TRACKERS(RECALL_TRACKERS)
) u_filter_checker (
    .clk               (clk),
    .rst_n             (rst_n),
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
    .m_recall_valid    (m_recall_valid),
    .m_recall_ready    (m_recall_ready),
    .m_recall_header   (m_recall_header),
    .s_recall_ack_valid(s_recall_ack_valid),
    .s_drain_valid     (s_drain_valid),
    .s_drain_ready     (s_drain_ready),
    .s_drain_first     (s_drain_first),
    .s_drain_limit     (s_drain_limit),
    .filter_trusted    (filter_trusted),
    .filter_valid_count(filter_valid_count),
    .recalls_in_flight (recalls_in_flight),
    .evt_protocol_error(evt_protocol_error)
);

bind rk_filter_pipe rk_filter_pipe_checker #(
    .SETS   (SETS),
    .SET_W  (SET_W),
    .TAG_W  (TAG_W),
    .ENTRY_W(ENTRY_W),
    .ROW_W  (ROW_W)
) u_filter_pipe_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .init       (init_reg),
    .port_busy  (port_busy),
    .issue_read (issue_read),
    .issues     ({issue_done, issue_host, issue_pick, issue_walk, issue_lookup}),
    .s2_valid   (s2_valid_reg),
    .s2_kind    (s2_kind_reg),
    .s2_set     (s2_set_reg),
    .s2_way     (s2_way_reg),
    .s2_held    (s2_held_reg),
    .row        (row),
    .new_row    (new_row),
    .modifies   (modifies),
    .start      (start),
    .start_at   (start_at),
    .release_now(release_now),
    .push_valid (push_valid_reg),
    .push_ready (queue_ready)
);

bind rk_recall_table rk_recall_table_checker #(
    .TRACKERS (TRACKERS),
    .SET_W    (SET_W),
    .TRACKER_W(TRACKER_W),
    .ANSWER_W (ANSWER_W)
) u_recall_table_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_up        (link_up),
    .state          (state_reg),
    .region         (region_reg),
    .claim_valid    (claim_valid),
    .claim_tracker  (claim_tracker),
    .release_valid  (release_valid),
    .release_tracker(release_tracker),
    .blocked        (s_recall_blocked),
    .offer_load     (offer_load),
    .offer_index    (offer_index),
    .offer_valid    (offer_valid_reg),
    .offer_tracker  (offer_tracker_reg),
    .answers_sum    (answers_sum),
    .answers_sent   (answers_sent),
    .busy_count     (busy_count_reg)
);
