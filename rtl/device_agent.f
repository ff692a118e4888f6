+incdir+rtl/include
rtl/common/rk_ram_sp.v
rtl/common/rk_ram_sp_tiles.v
rtl/common/rk_ram_sp_macro.v
rtl/common/rk_ram_1r1w.v
rtl/common/rk_ram_1r1w_tiles.v
rtl/common/rk_ram_1r1w_macro.v
rtl/common/rk_fifo.v
rtl/common/rk_fifo_ram.v
rtl/common/rk_fifo_ram_pair.v
rtl/common/rk_arb_rr.v
rtl/common/rk_credit_counter.v
rtl/common/rk_popcount8.v
rtl/common/rk_agent_regs_counter.v
rtl/common/rk_agent_regs_log.v
rtl/common/rk_agent_regs.v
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
rtl/device/rk_axi_burst_decode.v
rtl/device/rk_mshr_table.v
rtl/device/rk_req_issue.v
rtl/device/rk_write_buffer.v
rtl/device/rk_coalescer_intake.v
rtl/device/rk_coalescer_pipeline.v
rtl/device/rk_coalescer_slots.v
rtl/device/rk_coalescer.v
rtl/device/rk_distributor_queue.v
rtl/device/rk_distributor_buffer.v
rtl/device/rk_distributor_arrival.v
rtl/device/rk_distributor_order.v
rtl/device/rk_distributor_read.v
rtl/device/rk_distributor_write.v
rtl/device/rk_distributor.v
rtl/device/rk_gpu_port.v
rtl/device/rk_filter_pipe.v
rtl/device/rk_recall_table.v
rtl/device/rk_filter_walk.v
rtl/device/rk_filter.v
rtl/device/rk_host_handler_intake.v
rtl/device/rk_host_handler_table.v
rtl/device/rk_host_handler_write.v
rtl/device/rk_host_handler_read.v
rtl/device/rk_host_handler_pick.v
rtl/device/rk_host_handler.v
rtl/device/rk_mem_arb.v
rtl/device/rk_maint.v
rtl/device/rk_device_agent.v
