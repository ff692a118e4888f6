[options]
mode bmc
depth 20
timeout 1500

[engines]
abc bmc3

[script]
read_slang --top rk_client_mshr_formal -G ENTRIES=3 -U SYNTHESIS -I . rk_ram_1r1w.v rk_fifo_ram.v rk_client_mshr.v rk_client_mshr_formal.sv
prep -top rk_client_mshr_formal
memory_map
opt -fast
opt_clean -purge
flatten
techmap
opt -fast
setundef -zero

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo_ram.v
../../rtl/host/rk_client_mshr.v
rk_client_mshr_formal.sv
