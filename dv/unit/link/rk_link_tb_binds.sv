// Flit order checks between the two link ports. Credit-only flits are
// sequenced and delivered too, so the sender's whole intake is followed.
`include "rk_defs.vh"

bind rk_link_tb rk_link_pair_checker u_ab_checker (
    .clk              (clk),
    .sender_rst_n     (rst_a_n),
    .sender_up        (u_port_a.link_up),
    .taken            (u_port_a.u_link.u_tx.accept_new),
    .taken_payload    (u_port_a.u_link.u_tx.new_payload),
    .receiver_rst_n   (rst_b_n),
    .receiver_up      (u_port_b.link_up),
    .delivered        (u_port_b.rx_flit_valid),
    .delivered_payload(u_port_b.rx_flit_payload)
);

bind rk_link_tb rk_link_pair_checker u_ba_checker (
    .clk              (clk),
    .sender_rst_n     (rst_b_n),
    .sender_up        (u_port_b.link_up),
    .taken            (u_port_b.u_link.u_tx.accept_new),
    .taken_payload    (u_port_b.u_link.u_tx.new_payload),
    .receiver_rst_n   (rst_a_n),
    .receiver_up      (u_port_a.link_up),
    .delivered        (u_port_a.rx_flit_valid),
    .delivered_payload(u_port_a.rx_flit_payload)
);
