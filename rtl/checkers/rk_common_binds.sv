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
