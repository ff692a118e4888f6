[options]
mode prove
depth 4
timeout 1500

[engines]
smtbmc yices

[script]
read_slang --top rk_host_handler_formal -G TRACKERS=4 -G WRITE_TRACKERS=0 -G HELPERS=1 -D RK_FIFO_SHIFT_NAME=rk_fifo -I . rk_arb_rr.v rk_fifo_shift.v rk_ram_1r1w.v rk_ram_1r1w_tiles.v rk_ram_1r1w_macro.v rk_fakeregfile_model.v fakeregfile_32x46.v fakeregfile_64x64.v rk_host_handler_intake.v rk_host_handler_read.v rk_host_handler_write.v rk_host_handler_table.v rk_host_handler_pick.v rk_host_handler.v rk_host_handler_formal.sv
prep -top rk_host_handler_formal
flatten
memory_map
opt -fast
techmap
opt
setundef -anyseq

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_arb_rr.v
rk_fifo_shift.v
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_ram_1r1w_tiles.v
../../rtl/common/rk_ram_1r1w_macro.v
../../dv/macros/rk_fakeregfile_model.v
../../dv/macros/fakeregfile_32x46.v
../../dv/macros/fakeregfile_64x64.v
../../rtl/device/rk_host_handler_intake.v
../../rtl/device/rk_host_handler_read.v
../../rtl/device/rk_host_handler_write.v
../../rtl/device/rk_host_handler_table.v
../../rtl/device/rk_host_handler_pick.v
../../rtl/device/rk_host_handler.v
rk_host_handler_formal.sv
