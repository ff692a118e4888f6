+incdir+rtl/include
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
dv/unit/link/rk_link_tb_lane.sv
dv/unit/link/rk_link_tb.sv
dv/unit/link/rk_link_tb_binds.sv
