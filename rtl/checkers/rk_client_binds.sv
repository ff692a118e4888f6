// Checkers of the client and the fabric port
bind rk_client rk_client_checker u_client_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(s_req_valid),
    .req_ready(s_req_ready),
    .req_header(s_req_header),
    .wrt_valid(s_wrt_valid),
    .wrt_ready(s_wrt_ready),
    .wrt_payload({s_wrt_header, s_wrt_data, s_wrt_count, s_wrt_last}),
    .dat_valid(m_dat_valid),
    .dat_ready(m_dat_ready),
    .dat_payload({m_dat_header, m_dat_last, m_dat_count, m_dat_data}),
    .dat_count(m_dat_count),
    .dat_last(m_dat_last),
    .rsp_valid(m_rsp_valid),
    .rsp_ready(m_rsp_ready),
    .rsp_header(m_rsp_header),
    .creq_valid(m_creq_valid),
    .creq_ready(m_creq_ready),
    .creq_payload({m_creq_op, m_creq_txn, m_creq_line, m_creq_mask}),
    .crsp_valid(m_crsp_valid),
    .crsp_ready(m_crsp_ready),
    .crsp_payload({m_crsp_op, m_crsp_txn, m_crsp_line, m_crsp_state, m_crsp_data, m_crsp_err}),
    .cdat_valid(m_cdat_valid),
    .cdat_ready(m_cdat_ready),
    .cdat_payload({
      m_cdat_kind, m_cdat_txn, m_cdat_line, m_cdat_half, m_cdat_sectors, m_cdat_dirty, m_cdat_data
    }),
    .csnp_valid(s_csnp_valid),
    .csnp_ready(s_csnp_ready),
    .csnp_payload({s_csnp_op, s_csnp_txn, s_csnp_line}),
    .link_down(link_down)
);

bind rk_client_pipe rk_client_pipe_checker u_pipe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s1_lookup(s1_valid_reg && (s1_op_reg != OP_COMPLETE)),
    .hit_vector(hit_vector),
    .ans_push(ans_push_valid),
    .ans_count(ans_count),
    .crsp_push(crsp_push_valid),
    .crsp_count(crsp_count),
    .sdat_push(sdat_push_valid),
    .sdat_count(sdat_count),
    .retry_push(retry_push),
    .retry_count(retry_count),
    .mshr_alloc(mshr_alloc_valid),
    .mshr_free_any(mshr_free_any),
    .wb_alloc(wb_alloc_valid),
    .wb_free_any(wb_free_any),
    .s2_set_match_s1(s1_valid_reg && s2_valid_reg && (s1_set == s2_set)),
    .s1_op(s1_op_reg),
    .s2_op(s2_op_reg),
    .snoop_waiting(s_csnp_valid && !init_active && u_issue.crsp_room && u_issue.sdat_room),
    .snoop_taken(s_csnp_ready),
    .complete_taken(mshr_complete_take),
    .slot_read(s1_valid_reg && (s1_op_reg == OP_COMPLETE) && s1_write_reg)
);

bind rk_client_mshr rk_client_mshr_checker #(
    .ENTRIES(ENTRIES)
) u_mshr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (valid_reg),
    .acking      (acking_reg),
    .followed    (followed_reg),
    .behind      (behind_reg),
    .parked      (parked_reg),
    .free_index  (free_index_reg),
    .lines       (line_reg),
    .alloc_valid (alloc_valid && !alloc_park),
    .alloc_line  (alloc_line),
    .attach_valid(attach_valid),
    .match_any   (match_any),
    .match_full  (match_full),
    .comp_valid  (comp_valid),
    .comp_index  (comp_index),
    .fill_take   (fill_in_valid && fill_in_ready),
    .fill_index  (fill_in_index),
    .retire_valid(retire_valid),
    .retire_index(retire_index),
    .issue_valid (issue_valid),
    .issue_index (issue_index)
);

bind rk_client_wbuf rk_client_wbuf_checker #(
    .ENTRIES(ENTRIES)
) u_wbuf_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (valid_reg),
    .lines      (line_reg),
    .alloc_valid(alloc_valid),
    .alloc_line (alloc_line),
    .alloc_dirty(alloc_dirty),
    .alloc_index(free_index_reg),
    .dirty      (dirty_reg),
    .req_valid  (req_valid),
    .req_head   (req_head),
    .req_line   (req_line),
    .req_mask   (req_mask),
    .ack_valid  (ack_valid),
    .ack_index  (ack_index),
    .snoop_read (snoop_read_valid),
    .match_any  (match_any),
    .sending    (line_valid),
    .send_index (line_index)
);

bind rk_fabric_port rk_fabric_port_checker #(
    .RECALL_TRACKERS(RECALL_TRACKERS)
) u_fabric_port_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .snp_in      (s_fab_snp_valid),
    .snp_room    (snp_ready_unused),
    .rsp_in      (s_fab_rsp_valid),
    .rsp_room    (rsp_in_ready_unused),
    .dat_in      (s_fab_dat_valid),
    .dat_room    (dat_in_ready_unused),
    .req_out     (m_fab_req_valid),
    .req_recall  (m_fab_req_recall),
    .req_op      (m_fab_req_op),
    .recall_done (m_recall_done_valid),
    .tracker_busy(tracker_busy_reg),
    .done_tracker(rsp_in_tracker),
    .recall_send (recall_send),
    .normal_send (req_send)
);

bind rk_client_data rk_client_data_checker u_data_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .read_banks (read_banks),
    .store_banks(store_banks),
    .s4_banks   (s4_banks)
);

bind rk_client_write_intake rk_client_write_intake_checker #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_write_intake_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_pointer   (push_reg),
    .issue_pointer  (issue_reg),
    .release_pointer(release_reg),
    .push           (push),
    .take           (m_take),
    .rewind_valid   (rewind_valid),
    .rewind_pointer (rewind_pointer),
    .release_valid  (release_valid),
    .read_valid     (read_valid),
    .read_pointer   (read_pointer),
    .link_down      (link_down),
    .beat_fire      (beat_fire),
    .beat_header    (s_wrt_header),
    .beat_count     (s_wrt_count),
    .beat_last      (s_wrt_last),
    .slot_base      (slot_base_reg)
);

// The retry queue sits in the pipeline and waits on the miss table and the
// writeback buffer, so its checker is bound one level up
bind rk_client rk_client_retry_checker u_retry_checker (
    .clk(clk),
    .rst_n(rst_n),
    .retry_valid(u_pipe.retry_valid),
    .retry_pop(u_pipe.retry_pop),
    .retry_budget(u_pipe.u_issue.retry_budget_reg),
    .slot_open(u_pipe.u_issue.open_slot && u_pipe.u_issue.ans_room && !u_pipe.u_issue.take_snoop),
    .miss_busy(|u_mshr.valid_reg),
    .writeback_busy(|u_wbuf.valid_reg)
);

bind rk_fabric_credit_return rk_credit_return_checker #(
    .DEPTH (DEPTH),
    .OWED_W(OWED_W)
) u_credit_return_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .owed (owed_reg)
);

bind rk_client rk_client_owner_checker #(
    .ENTRIES(MSHRS)
) u_owner_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s2_lookup           (u_pipe.s2_valid_reg && !u_pipe.is_complete),
    .s2_hit              (u_pipe.s2_hit_reg),
    .s2_entry            (u_pipe.s2_entry_reg),
    .s2_snoop            (u_pipe.is_snoop),
    .s2_snoop_invalid    (u_pipe.s2_snoop_invalid_reg),
    .mshr_match_any      (u_pipe.mshr_match_any),
    .wb_match_any        (u_pipe.wb_match_any),
    .wb_match_dirty      (u_pipe.wb_match_dirty),
    .mshr_alloc          (u_pipe.mshr_alloc_valid && !u_pipe.mshr_alloc_park),
    .fresh_alloc         (u_pipe.fresh_alloc),
    .wb_alloc            (u_pipe.wb_alloc_valid),
    .wb_alloc_line       (u_pipe.wb_alloc_line),
    .wb_alloc_dirty      (u_pipe.wb_alloc_dirty),
    .snoop_update        (u_pipe.mshr_snoop_update_valid),
    .snoop_update_invalid(u_pipe.mshr_snoop_update_invalid),
    .s2_behind_snoop     (u_pipe.s2_behind_snoop_reg),
    .mshr_front          (u_mshr.match_reg & ~u_mshr.behind_reg),
    .complete_read       (u_pipe.is_complete && !u_pipe.s2_write_reg && !u_pipe.s2_error_reg),
    .complete_index      (u_pipe.s2_retire_index_reg),
    .state_write         (u_pipe.state_write),
    .state_write_entry   (u_pipe.state_write_entry),
    .crsp_push           (u_pipe.crsp_push_valid),
    .crsp_op             (u_pipe.crsp_push_op),
    .crsp_state          (u_pipe.crsp_push_state),
    .crsp_data           (u_pipe.crsp_push_data),
    .sdat_push           (u_pipe.sdat_push_valid),
    .sdat_mask           (u_pipe.sdat_push_mask),
    .lane_valid          (u_mshr.lane_valid_reg),
    .lane_index          (u_mshr.lane_index_reg),
    .lane_banks          (u_mshr.lane_banks),
    .mshr_valid          (u_mshr.valid_reg),
    .mshr_parked         (u_mshr.parked_reg),
    .mshr_lines          (u_mshr.line_reg),
    .mshr_held_valid     (u_mshr.held_valid_reg),
    .mshr_held_dirty     (u_mshr.held_dirty_reg),
    .mshr_written        (u_mshr.written_reg),
    .mshr_comp_state     (u_mshr.comp_state_reg)
);

bind rk_client_pipe rk_client_lookup_checker #(
    .SETS   (SETS),
    .ENTRY_W(ENTRY_W)
) u_lookup_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_active      (init_active),
    .s1_valid         (s1_valid_reg),
    .s1_behind_snoop  (s1_behind_snoop_reg),
    .s1_complete      (s1_op_reg == OP_COMPLETE),
    .s1_set           (s1_set),
    .chosen_way       (chosen_way),
    .chosen_entry     (chosen_entry),
    .state_write      (state_write),
    .state_write_set  (s2_set),
    .state_write_way  (s2_way_reg),
    .state_write_entry(state_write_entry),
    .hit_vector       (hit_vector),
    .s2_decides       ((read_hit && !s2_behind_snoop_reg) || write_merge || fresh_alloc),
    .s2_set           (s2_set),
    .s2_way           (s2_way_reg),
    .s2_entry         (s2_entry)
);
