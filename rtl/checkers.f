+incdir+rtl/include
rtl/checkers/rk_valid_ready_checker.sv
rtl/checkers/rk_fifo_checker.sv
rtl/checkers/rk_fifo_pair_checker.sv
rtl/checkers/rk_credit_checker.sv
rtl/checkers/rk_arb_checker.sv
rtl/checkers/rk_apb_checker.sv
rtl/checkers/rk_agent_regs_checker.sv
rtl/checkers/rk_common_binds.sv
rtl/checkers/rk_link_tx_checker.sv
rtl/checkers/rk_link_rx_checker.sv
rtl/checkers/rk_link_pair_checker.sv
rtl/checkers/rk_link_binds.sv
rtl/checkers/rk_coalescer_checker.sv
rtl/checkers/rk_coalescer_intake_checker.sv
rtl/checkers/rk_coalescer_slots_checker.sv
rtl/checkers/rk_mshr_table_checker.sv
rtl/checkers/rk_write_buffer_checker.sv
rtl/checkers/rk_flush_checker.sv
rtl/checkers/rk_coalescer_retire_checker.sv
rtl/checkers/rk_coalescer_sector_checker.sv
rtl/checkers/rk_coalescer_epoch_checker.sv
rtl/checkers/rk_coalescer_binds.sv
rtl/checkers/rk_maint_checker.sv
rtl/checkers/rk_mem_arb_checker.sv
rtl/checkers/rk_maint_binds.sv
rtl/checkers/rk_distributor_checker.sv
rtl/checkers/rk_distributor_queue_checker.sv
rtl/checkers/rk_distributor_bank_checker.sv
rtl/checkers/rk_distributor_ready_checker.sv
rtl/checkers/rk_distributor_lookup_checker.sv
rtl/checkers/rk_distributor_arrival_checker.sv
rtl/checkers/rk_distributor_order_checker.sv
rtl/checkers/rk_distributor_binds.sv
rtl/checkers/rk_packer_checker.sv
rtl/checkers/rk_packer_queue_checker.sv
rtl/checkers/rk_unpacker_checker.sv
rtl/checkers/rk_rx_slot_queue_checker.sv
rtl/checkers/rk_rx_buffer_checker.sv
rtl/checkers/rk_link_port_binds.sv
rtl/checkers/rk_client_checker.sv
rtl/checkers/rk_client_pipe_checker.sv
rtl/checkers/rk_client_data_checker.sv
rtl/checkers/rk_client_mshr_checker.sv
rtl/checkers/rk_client_wbuf_checker.sv
rtl/checkers/rk_client_write_intake_checker.sv
rtl/checkers/rk_client_retry_checker.sv
rtl/checkers/rk_client_owner_checker.sv
rtl/checkers/rk_client_lookup_checker.sv
rtl/checkers/rk_fabric_port_checker.sv
rtl/checkers/rk_credit_return_checker.sv
rtl/checkers/rk_client_binds.sv
rtl/checkers/rk_host_handler_checker.sv
rtl/checkers/rk_host_handler_table_checker.sv
rtl/checkers/rk_host_handler_order_checker.sv
rtl/checkers/rk_host_handler_index_checker.sv
rtl/checkers/rk_host_handler_binds.sv
rtl/checkers/rk_filter_checker.sv
rtl/checkers/rk_filter_pipe_checker.sv
rtl/checkers/rk_recall_table_checker.sv
rtl/checkers/rk_filter_walk_checker.sv
rtl/checkers/rk_filter_binds.sv
rtl/checkers/rk_proxy_checker.sv
rtl/checkers/rk_proxy_tags_checker.sv
rtl/checkers/rk_host_recall_checker.sv
rtl/checkers/rk_proxy_binds.sv
rtl/checkers/rk_proxy_order_checker.sv
rtl/checkers/rk_proxy_order_binds.sv
