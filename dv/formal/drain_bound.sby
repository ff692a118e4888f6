[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang --top rk_filter_walk_formal -G ENTRIES=16 -G TAG_W=2 -G HOP_GAP=1 -D BOUND -D BOUNDED -I . rk_ram_sp.v rk_fifo_ram.v rk_ram_1r1w.v rk_arb_rr.v rk_filter_pipe.v rk_recall_table.v rk_filter_walk.v rk_filter_walk_formal.sv
prep -top rk_filter_walk_formal
flatten
techmap
opt -fast
setundef -zero

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_sp.v
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo_ram.v
../../rtl/common/rk_arb_rr.v
../../rtl/device/rk_filter_pipe.v
../../rtl/device/rk_recall_table.v
../../rtl/device/rk_filter_walk.v
rk_filter_walk_formal.sv
