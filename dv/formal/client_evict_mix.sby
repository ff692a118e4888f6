[options]
mode bmc
depth 84
timeout 1500

[engines]
abc bmc3

[script]
read_slang --top rk_client_evict_formal -G MIXED=1 -U SYNTHESIS -I . rk_ram_sp.v rk_ram_1r1w.v rk_fifo.v rk_fifo_ram.v rk_client_write_intake.v rk_client_issue.v rk_client_lookup.v rk_client_data.v rk_client_push.v rk_client_pipe.v rk_client_mshr.v rk_client_wbuf.v rk_popcount8.v rk_client_answer.v rk_client.v rk_client_formal.sv rk_client_evict_formal.sv
prep -top rk_client_evict_formal
memory_map
opt -fast
opt_clean -purge
flatten
techmap
opt -fast
setundef -zero

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_sp.v
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo.v
../../rtl/common/rk_fifo_ram.v
../../rtl/host/rk_client_write_intake.v
../../rtl/host/rk_client_issue.v
../../rtl/host/rk_client_lookup.v
../../rtl/host/rk_client_data.v
../../rtl/host/rk_client_push.v
../../rtl/host/rk_client_pipe.v
../../rtl/host/rk_client_mshr.v
../../rtl/host/rk_client_wbuf.v
../../rtl/common/rk_popcount8.v
../../rtl/host/rk_client_answer.v
../../rtl/host/rk_client.v
rk_client_formal.sv
rk_client_evict_formal.sv
