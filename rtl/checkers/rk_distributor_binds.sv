// Checkers of the response distributor
`include "rk_defs.vh"
bind rk_distributor rk_distributor_checker u_distributor_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rdata      (s_axi_rdata),
    .s_axi_rresp      (s_axi_rresp),
    .s_axi_rlast      (s_axi_rlast),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     (s_axi_rready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_dat_valid      (s_dat_valid),
    .s_dat_ready      (s_dat_ready),
    .s_dat_tag        (s_dat_header[`RK_HDR_TAG]),
    .s_dat_mask       (s_dat_header[`RK_HDR_MASK]),
    .s_dat_data       (s_dat_data),
    .s_dat_count      (s_dat_count),
    .s_dat_last       (s_dat_last),
    .s_rsp_valid      (s_rsp_valid),
    .s_rsp_ready      (s_rsp_ready),
    .s_rsp_opcode     (s_rsp_header[`RK_HDR_OPCODE]),
    .s_rsp_tag        (s_rsp_header[`RK_HDR_TAG]),
    .s_rsp_mask       (s_rsp_header[`RK_HDR_MASK]),
    .s_rsp_err        (s_rsp_header[`RK_HDR_ERR]),
    .err_valid        (err_valid),
    .err_mshr         (err_mshr),
    .err_mask         (err_mask),
    .wdone_valid      (wdone_valid),
    .wdone_mshr       (wdone_mshr),
    .wdone_error      (wdone_error),
    .link_up          (link_up),
    .link_down        (link_down),
    .wt_valid         (wt_valid),
    .wt_waiter        (wt_waiter),
    .wt_write         (wt_write),
    .wt_mshr          (wt_mshr),
    .wt_id            (wt_id),
    .wt_addr          (wt_addr),
    .wt_len           (wt_len),
    .wt_size          (wt_size),
    .wt_burst         (wt_burst),
    .wt_error         (wt_error),
    .read_push_valid  (read_push_valid),
    .read_push_waiter (read_push_waiter),
    .read_check_valid (read_check_valid),
    .read_check_waiter(read_check_waiter),
    .write_push_valid (write_push_valid),
    .write_push_waiter(write_push_waiter),
    .srv_read_valid   (srv_read_valid),
    .srv_read_waiter  (srv_read_waiter),
    .srv_read_mshr    (srv_read_mshr),
    .srv_write_valid  (srv_write_valid),
    .srv_write_waiter (srv_write_waiter),
    .srv_write_mshr   (srv_write_mshr),
    .burst_valid      (u_read.burst_valid),
    .beat_room        ({1'b0, u_read.out_count} + {3'd0, u_read.out_pending_reg} < 4'd4),
    .beat_issue       (u_read.beat_issue),
    .response_valid   (u_write.entry_valid),
    .response_pop     (u_write.entry_pop)
);

bind rk_distributor_queue rk_distributor_queue_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_queue_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_valid (first_valid),
    .second_valid(second_valid),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_data      (m_data),
    .count       (count)
);

bind rk_distributor_buffer rk_distributor_bank_checker u_bank_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .beat_valid  (stage_valid_reg),
    .beat_sectors(sectors_here),
    .beat_mask   (stage_mask_reg),
    .beat_count  (stage_count_reg)
);

bind rk_distributor_read rk_distributor_ready_checker u_ready_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (push_valid_reg || check_valid_reg),
    .queue_ready(queue_ready)
);

bind rk_distributor_write rk_distributor_ready_checker u_ready_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (push_valid_reg),
    .queue_ready(queue_ready)
);

bind rk_distributor_order rk_distributor_lookup_checker #(
    .WAITER_W(WAITER_W)
) u_lookup_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .attach_valid(wt_valid),
    .lookup_busy (lookup_busy_reg),
    .lookup_tail (lookup_tail),
    .table_busy  (id_tail_valid_reg[attach_list]),
    .table_tail  (u_id_tail.g_flop.memory[attach_list])
);

// The same check for the wait-list tail read a cycle ahead
bind rk_distributor_order rk_distributor_lookup_checker #(
    .WAITER_W(WAITER_W)
) u_wait_lookup_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .attach_valid(attach_wait_append && !append_same_mshr),
    .lookup_busy (attach_base_nonempty),
    .lookup_tail (attach_tail_reg),
    .table_busy  (attach_base_nonempty),
    .table_tail  (wait_tail_reg[wt_mshr])
);

bind rk_distributor_arrival rk_distributor_arrival_checker #(
    .MASK_W (MASK_W),
    .COUNT_W(COUNT_W),
    .MSHRS  (MSHRS),
    .MSHR_W (MSHR_W)
) u_arrival_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .attach_valid  (attach_valid),
    .lookup_arrived(attach_arrived_reg),
    .lookup_fresh  (attach_fresh_reg),
    .table_arrived (arrived_reg[attach_mshr]),
    .table_count   (waiter_count_reg[attach_mshr]),
    .data_event    (answer_from_data),
    .data_mshr     (beat_mshr),
    .error_event   (read_error),
    .done_event    (write_done),
    .response_mshr (response_mshr_reg),
    .abort_event   (abort_valid),
    .abort_mshr    (abort_mshr),
    .walk_load     (walk_load),
    .walk_head     (read_walk_head),
    .lane_load     (lane_load),
    .lane_head     (write_walk_head),
    .lane_valid    (lane_valid_reg),
    .lane_ready    (lane_ready)
);

bind rk_distributor_order rk_distributor_order_checker #(
    .WAITERS (WAITERS),
    .WAITER_W(WAITER_W),
    .ID_W    (ID_W),
    .MSHR_W  (MSHR_W)
) u_order_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .attach_valid        (wt_valid),
    .attach_counted      (wt_valid && !wt_error),
    .attach_waiter       (wt_waiter),
    .attach_write        (wt_write),
    .attach_mshr         (wt_mshr),
    .attach_id           (wt_id),
    .lane_take           (lane_take),
    .lane_mshr           (lane_mshr),
    .lane_list_head      (wait_head_reg[lane_mshr]),
    .lane_list_tail      (wait_tail_reg[lane_mshr]),
    .lane_check          (lane_check_valid_reg),
    .lane_waiter         (lane_waiter_reg),
    .lane_id             (lane_id),
    .lane_ready          (lane_ready),
    .lane_head           (lane_head),
    .lane_waiter_ready   (data_ready_reg[lane_waiter_reg]),
    .write_promotion_room(write_promotion_room),
    .check_holds_write   (check_holds_write),
    .check_valid         (check_valid_reg),
    .check_waiter        (check_waiter_reg),
    .check_write_push    (check_write_push),
    .check_write_dispatch(check_dispatch && check_write),
    .lane_push           (lane_push),
    .lane_dispatch       (lane_dispatch),
    .head                (head_reg),
    .data_ready          (data_ready_reg),
    .read_push_valid     (read_push_valid),
    .read_push_waiter    (read_push_waiter),
    .read_check_valid    (read_check_valid),
    .read_check_waiter   (read_check_waiter),
    .write_push_valid    (write_push_valid),
    .write_push_waiter   (write_push_waiter),
    .read_first_valid    (u_read_promotion.first_valid),
    .read_first_waiter   (u_read_promotion.first_data[PROMOTION_W-1-:WAITER_W]),
    .read_second_valid   (u_read_promotion.second_valid),
    .read_second_waiter  (u_read_promotion.second_data[PROMOTION_W-1-:WAITER_W]),
    .read_pop            (read_promotion_pop),
    .read_pop_waiter     (read_promotion_waiter),
    .write_first_valid   (u_write_promotion.first_valid),
    .write_first_waiter  (u_write_promotion.first_data[PROMOTION_W-1-:WAITER_W]),
    .write_second_valid  (u_write_promotion.second_valid),
    .write_second_waiter (u_write_promotion.second_data[PROMOTION_W-1-:WAITER_W]),
    .write_pop           (write_promotion_pop),
    .write_pop_waiter    (write_promotion_waiter)
);

