+incdir+rtl/include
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
