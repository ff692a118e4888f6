[options]
mode bmc
depth 11
timeout 1500

[engines]
abc bmc3

[script]
read_slang --top rk_distributor_order_formal -G MSHRS=2 -I . rk_ram_1r1w.v rk_fifo.v rk_fifo_ram.v rk_fifo_ram_pair.v rk_distributor_queue.v rk_distributor_buffer.v rk_distributor_arrival.v rk_distributor_order.v rk_distributor_read.v rk_distributor_write.v rk_distributor.v rk_distributor_order_formal.sv
prep -top rk_distributor_order_formal
flatten
techmap
opt -fast
setundef -zero

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo.v
../../rtl/common/rk_fifo_ram.v
../../rtl/common/rk_fifo_ram_pair.v
../../rtl/device/rk_distributor_queue.v
../../rtl/device/rk_distributor_buffer.v
../../rtl/device/rk_distributor_arrival.v
../../rtl/device/rk_distributor_order.v
../../rtl/device/rk_distributor_read.v
../../rtl/device/rk_distributor_write.v
../../rtl/device/rk_distributor.v
rk_distributor_order_formal.sv
