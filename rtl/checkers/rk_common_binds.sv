// Checkers of the common library
bind rk_fifo rk_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind rk_fifo_ram rk_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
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
