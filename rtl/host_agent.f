+incdir+rtl/include
rtl/common/rk_ram_sp.v
rtl/common/rk_ram_sp_tiles.v
rtl/common/rk_ram_sp_macro.v
rtl/common/rk_ram_1r1w.v
rtl/common/rk_ram_1r1w_tiles.v
rtl/common/rk_ram_1r1w_macro.v
rtl/common/rk_fifo.v
rtl/common/rk_fifo_ram.v
rtl/common/rk_arb_rr.v
rtl/common/rk_credit_counter.v
rtl/common/rk_popcount8.v
rtl/common/rk_agent_regs_counter.v
rtl/common/rk_agent_regs_log.v
rtl/common/rk_agent_regs.v
rtl/host/rk_fabric_credit_return.v
rtl/host/rk_fabric_port.v
rtl/host/rk_header_arb.v
rtl/host/rk_proxy_pick.v
rtl/host/rk_proxy_tags.v
rtl/host/rk_proxy_send.v
rtl/host/rk_proxy_deliver.v
rtl/host/rk_host_recall.v
rtl/host/rk_proxy.v
rtl/host/rk_client_write_intake.v
rtl/host/rk_client_mshr.v
rtl/host/rk_client_wbuf.v
rtl/host/rk_client_answer.v
rtl/host/rk_client_data.v
rtl/host/rk_client_issue.v
rtl/host/rk_client_lookup.v
rtl/host/rk_client_push.v
rtl/host/rk_client_pipe.v
rtl/host/rk_client.v
rtl/link/rk_crc32.v
rtl/link/rk_link_rx.v
rtl/link/rk_link_tx.v
rtl/link/rk_link.v
rtl/link/rk_packer_header_queue.v
rtl/link/rk_packer_data_queue.v
rtl/link/rk_packer.v
rtl/link/rk_unpacker.v
rtl/link/rk_rx_slot_queue.v
rtl/link/rk_rx_header_buffer.v
rtl/link/rk_rx_data_buffer.v
rtl/link/rk_link_port.v
rtl/host/rk_host_agent.v
