// Checkers of the host-request handler
`include "rk_defs.vh"

bind rk_host_handler rk_host_handler_checker #(
    .TRACKERS      (TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .COUNT_W       (COUNT_W)
) u_host_handler_checker (
    .clk(clk),
    .rst_n(rst_n),
    .free_vector(free_vector),
    .free_count(free_count_reg),
    .alloc(new_valid),
    .alloc_write(new_write),
    .alloc_free(free_vector[next_free_reg]),
    .inval_ack(s_inval_ack),
    .ack_expected(ack_head_valid),
    .hop_result(s_hop_valid),
    .result_in_filter(u_table.state_reg[s_hop_tracker] == u_table.FILTER),
    .result_parked(s_hop_result == `RK_HOP_PARKED),
    .result_write(u_table.write_reg[s_hop_tracker]),
    .rbeat(m_axi_rvalid),
    .rbeat_expected  ((u_table.state_reg[rbeat_index] == u_table.MEMORY_WAIT) &&
                      !u_table.write_reg[rbeat_index]),
    .bresp(m_axi_bvalid),
    .bresp_expected  ((u_table.state_reg[m_axi_bid[INDEX_W-1:0]] == u_table.MEMORY_WAIT) &&
                      u_table.write_reg[m_axi_bid[INDEX_W-1:0]])
);

bind rk_host_handler_table rk_host_handler_table_checker #(
    .TRACKERS(TRACKERS),
    .STATE_W (STATE_W),
    .ORDER   (ORDER)
) u_table_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (state_reg),
    .pred      (pred_reg),
    .chain     (chain_reg),
    .link_valid(link_valid),
    .chain_hit (chain_hit),
    .snap_valid(snap_valid),
    .snap_hit  (region_match & (granted_reg | granted_now)),
    .block     (block_reg),
    .line      (line_reg),
    .tail      (tail_reg)
);

// Handshakes the handler drives
bind rk_host_handler rk_valid_ready_checker #(
    .WIDTH(`RK_SLOT_W + `RK_PAYLOAD_W + `RK_SLOT_COUNT_W + 1)
) u_dat_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_dat_valid),
    .ready(m_dat_ready),
    .data ({m_dat_header, m_dat_data, m_dat_count, m_dat_last})
);

bind rk_host_handler rk_valid_ready_checker #(
    .WIDTH(`RK_SLOT_W)
) u_rsp_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_rsp_valid),
    .ready(m_rsp_ready),
    .data (m_rsp_header)
);

bind rk_host_handler rk_valid_ready_checker #(
    .WIDTH(`RK_HOST_TRACKER_W + `RK_LINE_ADDR_W + 1)
) u_hop_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_hop_valid),
    .ready(m_hop_ready),
    .data ({m_hop_tracker, m_hop_line, m_hop_write})
);

bind rk_host_handler rk_valid_ready_checker #(
    .WIDTH(`RK_LINE_ADDR_W + `RK_INVAL_SIZE_W)
) u_inval_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_inval_valid),
    .ready(m_inval_ready),
    .data ({m_inval_line, m_inval_size})
);

bind rk_host_handler rk_valid_ready_checker #(
    .WIDTH(`RK_MEM_ID_W + `RK_AXI_ADDR_W)
) u_ar_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axi_arvalid),
    .ready(m_axi_arready),
    .data ({m_axi_arid, m_axi_araddr})
);

bind rk_host_handler rk_valid_ready_checker #(
    .WIDTH(`RK_MEM_ID_W + `RK_AXI_ADDR_W)
) u_aw_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axi_awvalid),
    .ready(m_axi_awready),
    .data ({m_axi_awid, m_axi_awaddr})
);

bind rk_host_handler rk_valid_ready_checker #(
    .WIDTH(`RK_AXI_DATA_W + `RK_AXI_STRB_W + 1)
) u_w_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axi_wvalid),
    .ready(m_axi_wready),
    .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
);

bind rk_host_handler rk_host_handler_order_checker #(
    .TRACKERS(TRACKERS)
) u_host_handler_order_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .hop_result     (s_hop_valid),
    .hop_tracker    (s_hop_tracker),
    .hop_parked     (s_hop_result == `RK_HOP_PARKED),
    .hop_line       (u_table.line_reg[s_hop_tracker]),
    .hop_write      (u_table.write_reg[s_hop_tracker]),
    .hop_claim      (u_table.claim_reg[s_hop_tracker]),
    .inval_taken    (m_inval_valid && m_inval_ready),
    .inval_line     (m_inval_line),
    .inval_ack      (s_inval_ack),
    .ar_taken       (m_axi_arvalid && m_axi_arready),
    .ar_tracker     (m_axi_arid[INDEX_W-1:0]),
    .aw_taken       (m_axi_awvalid && m_axi_awready),
    .aw_tracker     (m_axi_awid[INDEX_W-1:0]),
    .rsp_taken      (rsp_taken),
    .rsp_tracker    (rsp_index_reg),
    .dat_taken      (dat_taken),
    .dat_tracker    (dat_out_index),
    .orphan_released(orphan_release_reg),
    .orphan_tracker (orphan_index_reg)
);

bind rk_host_handler rk_host_handler_index_checker #(
    .TRACKERS(TRACKERS),
    .INDEX_W (INDEX_W),
    .LINE_W  (LINE_W)
) u_host_handler_index_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .state           (u_table.state_reg),
    .table_line      (u_table.line_reg),
    .table_write     (u_table.write_reg),
    .next_free_valid (next_free_valid_reg),
    .next_free       (next_free_reg),
    .next_free_onehot(next_free_onehot_reg),
    .orphan_release  (orphan_release_reg),
    .orphan_index    (orphan_index_reg),
    .hop_valid       (hop_valid_reg),
    .hop_tracker     (hop_tracker_reg),
    .hop_line        (hop_line_reg),
    .hop_write       (hop_write_reg),
    .result_valid    (result_valid_reg),
    .result_index    (result_index_reg),
    .link_valid      (link_valid_reg),
    .link_index      (link_index_reg),
    .link_line       (link_line_reg),
    .inval_valid     (inval_valid_reg),
    .inval_index     (inval_index_reg),
    .inval_line      (m_inval_line),
    .ar_valid        (ar_valid_reg),
    .ar_index        (ar_index_reg),
    .aw_valid        (aw_valid_reg),
    .aw_index        (aw_index_reg),
    .rsp_valid       (rsp_valid_reg),
    .rsp_index       (rsp_index_reg),
    .inval_taken     (m_inval_valid && m_inval_ready),
    .inval_ack       (s_inval_ack),
    .ack_head_valid  (ack_head_valid_reg),
    .ack_index       (ack_index_reg),
    .ack_order_count (u_ack_order.count)
);
