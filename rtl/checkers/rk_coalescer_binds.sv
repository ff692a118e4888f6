// Checkers of the request coalescer
`include "rk_defs.vh"
bind rk_coalescer rk_coalescer_checker #(
    .DRAIN_CYCLES(DRAIN_CYCLES),
    .MSHRS       (MSHRS)
) u_coalescer_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .arvalid        (s_axi_arvalid),
    .arready        (s_axi_arready),
    .ar_payload     ({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}),
    .awvalid        (s_axi_awvalid),
    .awready        (s_axi_awready),
    .aw_payload     ({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}),
    .wvalid         (s_axi_wvalid),
    .wready         (s_axi_wready),
    .w_payload      ({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
    .req_valid      (m_req_valid),
    .req_ready      (m_req_ready),
    .req_header     (m_req_header),
    .wrt_valid      (m_wrt_valid),
    .wrt_ready      (m_wrt_ready),
    .wrt_payload    ({m_wrt_header, m_wrt_data, m_wrt_count, m_wrt_last}),
    .enable         (intake_enable),
    .link_down      (link_down),
    .walk_pending   (walk_pending_reg),
    .walk_active    (walk_active_reg),
    .walk_index     (walk_index_reg),
    .req_before_down(req_before_down_reg),
    .wrt_before_down(wrt_before_down_reg)
);

bind rk_coalescer_intake rk_coalescer_intake_checker #(
    .AW_QUEUE_DEPTH(AW_QUEUE_DEPTH),
    .COUNT_W       (QUEUE_COUNT_W),
    .HEAD_W        (ID_W + ADDR_W + LEN_W + SIZE_W + BURST_W)
) u_coalescer_intake_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ar_take       (ar_take),
    .aw_take       (aw_take),
    .aw_enter      (aw_enter),
    .aw_push       (aw_push),
    .head_take     (head_take),
    .head_legal    (head_legal),
    .reject_done   (reject_done),
    .queue_count   (queue_count_reg),
    .released_count(released_count_reg),
    .queue_legal   (queue_legal_reg),
    .head          ({head_id, head_addr, head_len, head_size, head_burst})
);

bind rk_coalescer_slots rk_coalescer_slots_checker #(
    .GROUPS (GROUPS),
    .MSHRS  (MSHRS),
    .WAITERS(WAITERS)
) u_coalescer_slots_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid_vector   (valid_vector),
    .retire_vector  (retire_vector),
    .retired        (retired_reg),
    .group_valid    (group_valid_reg),
    .push_valid     (push_valid_reg),
    .push_index     (push_index_reg),
    .list_push_ready(list_ready),
    .list_take      (list_take),
    .list_valid     (list_valid),
    .list_data      (list_data),
    .list_count     (list_count),
    .mshr_fresh     (mshr_fresh_reg),
    .alloc          (alloc),
    .alloc_ready    (alloc_valid_reg),
    .alloc_index    (alloc_index_reg),
    .spare_valid    (spare_valid_reg),
    .spare_index    (spare_index_reg),
    .take_waiter    (take_waiter),
    .fresh_left     (fresh_left),
    .free_valid     (free_m_valid),
    .free_push      (srv_valid),
    .free_push_ready(free_s_ready),
    .mshr_free      (mshr_free_reg),
    .waiter_free    (waiter_free_reg)
);

bind rk_mshr_table rk_mshr_table_checker #(
    .MSHRS  (MSHRS),
    .WAITERS(WAITERS)
) u_mshr_table_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid           (valid_reg),
    .open            (open_reg),
    .stale           (stale_reg),
    .write           (write_reg),
    .latest          (latest_reg),
    .done            (done_reg),
    .line            (line_reg),
    .pending         (pending_reg),
    .waiters         (waiters_reg),
    .outstanding     (outstanding_reg),
    .alloc_valid     (alloc_valid),
    .alloc_index     (alloc_index),
    .alloc_write     (alloc_write),
    .alloc_line      (alloc_line),
    .alloc_held      (alloc_held),
    .alloc_hold_index(alloc_hold_index),
    .attach_valid    (attach_valid),
    .attach_index    (attach_index),
    .close_valid     (close_valid),
    .close_index     (close_index),
    .unlatest_valid  (unlatest_valid),
    .unlatest_index  (unlatest_index),
    .issue_ready     (ready_vector),
    .issue_valid     (issue_valid),
    .issue_index     (issue_index),
    .send_valid      (send_valid),
    .send_index      (send_index),
    .answer_valid    (answer_valid),
    .answer_index    (answer_index),
    .answer_mask     (answer_mask),
    .done_valid      (done_valid),
    .done_index      (done_index),
    .serve_valid     (serve_valid),
    .serve_index     (serve_index),
    .abort_valid     (abort_valid),
    .walk_index      (walk_index)
);

bind rk_write_buffer rk_write_buffer_checker u_write_buffer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .order_valid     (order_valid),
    .order_ready     (order_s_ready),
    .image_push      (image_push),
    .image_ready     (image_s_ready),
    .load            (load),
    .image_valid     (image_m_valid || sending_reg),
    .order_head_valid(order_m_valid || sending_reg)
);

bind rk_coalescer rk_flush_checker #(
    .SETTLE_W     (SETTLE_W),
    .SETTLE_CYCLES(SETTLE_CYCLES)
) u_flush_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush_valid  (s_flush_valid),
    .flush_ready  (s_flush_ready),
    .flush_line   (s_flush_line),
    .flush_size   (s_flush_size),
    .flush_drained(m_flush_drained),
    .flush_release(s_flush_release),
    .flush_active (flush_active_reg),
    .page_line    (flush_line_reg),
    .page_big     (flush_size_reg),
    .ar_take      (ar_take),
    .ar_line      (s_axi_araddr[OFFSET_W+LINE_W-1:OFFSET_W]),
    .alloc_read   (alloc && !c_write),
    .alloc_line   (c_line),
    .page_rows    (u_table.valid_reg & ~u_table.write_reg & u_table.page_equal),
    .marks        (u_table.flush_mark_reg),
    .attach       (attach),
    .attach_index (resolved_open_index),
    .op_line      (c_line),
    .wt_valid     (wt_valid),
    .wt_waiter    (wt_waiter),
    .wt_write     (wt_write),
    .wt_error     (wt_error),
    .srv_valid    (srv_valid),
    .srv_waiter   (srv_waiter)
);

bind rk_coalescer rk_coalescer_retire_checker u_coalescer_retire_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (m_req_valid),
    .req_ready    (m_req_ready),
    .req_tag      (m_req_header[`RK_HDR_TAG]),
    .req_mask     (m_req_header[`RK_HDR_MASK]),
    .wrt_valid    (m_wrt_valid),
    .wrt_ready    (m_wrt_ready),
    .wrt_last     (m_wrt_last),
    .wrt_tag      (m_wrt_header[`RK_HDR_TAG]),
    .wt_valid     (wt_valid),
    .wt_waiter    (wt_waiter),
    .wt_mshr      (wt_mshr),
    .wt_error     (wt_error),
    .ans_valid    (ans_valid),
    .ans_mshr     (ans_mshr),
    .wdone_valid  (wdone_valid),
    .wdone_mshr   (wdone_mshr),
    .srv_valid    (srv_valid),
    .srv_waiter   (srv_waiter),
    .srv_mshr     (srv_mshr),
    .alloc_valid  (u_table.alloc_valid),
    .alloc_index  (u_table.alloc_index),
    .abort_valid  (u_table.abort_valid),
    .abort_index  (u_table.walk_index),
    .retire_vector(u_table.retire_vector),
    .valid        (u_table.valid_reg),
    .busy         (u_table.busy),
    .link_down    (link_down),
    .walk_active  (walk_active_reg),
    .walk_index   (walk_index_reg)
);

bind rk_coalescer rk_coalescer_sector_checker #(
    .MSHRS  (MSHRS),
    .WAITERS(WAITERS)
) u_coalescer_sector_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (m_req_valid),
    .req_ready  (m_req_ready),
    .req_tag    (m_req_header[`RK_HDR_TAG]),
    .req_mask   (m_req_header[`RK_HDR_MASK]),
    .wt_valid   (wt_valid),
    .wt_waiter  (wt_waiter),
    .wt_write   (wt_write),
    .wt_mshr    (wt_mshr),
    .wt_sectors (wt_sectors),
    .wt_error   (wt_error),
    .ans_valid  (ans_valid),
    .ans_mshr   (ans_mshr),
    .ans_mask   (ans_mask),
    .srv_valid  (srv_valid),
    .srv_waiter (srv_waiter),
    .abort_valid(u_table.abort_valid),
    .abort_mshr (u_table.walk_index),
    .pending    (u_table.pending_reg),
    .link_down  (link_down),
    .walk_active(walk_active_reg),
    .walk_index (walk_index_reg)
);

bind rk_coalescer rk_coalescer_epoch_checker #(
    .MSHRS(MSHRS)
) u_coalescer_epoch_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (m_req_valid),
    .req_tag    (m_req_header[`RK_HDR_TAG]),
    .wt_valid   (wt_valid),
    .wt_write   (wt_write),
    .wt_mshr    (wt_mshr),
    .wt_error   (wt_error),
    .wdone_valid(wdone_valid),
    .wdone_mshr (wdone_mshr),
    .abort_valid(u_table.abort_valid),
    .abort_mshr (u_table.walk_index),
    .alloc_valid(u_table.alloc_valid),
    .alloc_index(u_table.alloc_index),
    .alloc_write(u_table.alloc_write),
    .alloc_line (u_table.alloc_line),
    .valid      (u_table.valid_reg),
    .write      (u_table.write_reg),
    .line       (u_table.line_reg)
);
