// Checkers of the common library
`include "rk_defs.vh"

bind rk_fifo rk_fifo_checker #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .VALID_DELAY(0)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind rk_fifo_ram rk_fifo_checker #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .VALID_DELAY(1)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind rk_fifo_ram_pair rk_fifo_pair_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_pair_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_valid (first_valid),
    .first_data  (first_data),
    .second_valid(second_valid),
    .second_data (second_data),
    .s_ready     (s_ready),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_data      (m_data),
    .count       (count),
    .push_bank   (push_bank_reg),
    .pop_bank    (pop_bank_reg),
    .bank_push   (bank_push),
    .bank_ready  (bank_ready),
    .bank_count_0(bank_count[0+:BANK_COUNT_W]),
    .bank_count_1(bank_count[BANK_COUNT_W+:BANK_COUNT_W])
);

bind rk_credit_counter rk_credit_checker #(
    .WIDTH(WIDTH)
) u_credit_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .load (load),
    .add  (add),
    .sub  (sub),
    .count(count)
);

bind rk_arb_rr rk_arb_checker #(
    .N(N)
) u_arb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);

bind rk_agent_regs rk_apb_checker #(
    .ADDR_W(`RK_APB_ADDR_W),
    .DATA_W(`RK_APB_DATA_W)
) u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .prdata (s_apb_prdata),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr)
);

bind rk_agent_regs rk_agent_regs_checker #(
    .DEVICE        (DEVICE),
    .FILTER_COUNT_W(FILTER_COUNT_W),
    .INDEX_W       (`RK_RING_INDEX_W),
    .SIZE_W        (`RK_RING_LOG_SIZE_W),
    .IRQ_W         (`RK_IRQ_W)
) u_regs_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (s_apb_psel),
    .penable     (s_apb_penable),
    .pwrite      (s_apb_pwrite),
    .irq         (irq),
    .irq_status  (irq_status_reg),
    .irq_enable  (irq_enable_reg),
    .filter_valid(filter_valid_reg),
    .filter_high (filter_high_reg),
    .ring_clear  (ring_clear),
    .ring_restart(ring_restart),
    .ring_enable (ring_enable_reg),
    .ring_busy   (ring_busy),
    .ring_size   (ring_size_reg),
    .ring_tail   (ring_tail_reg)
);
