[options]
mode cover
depth 84
skip 78
vcd off
timeout 1500

[engines]
smtbmc yices

[script]
read_slang --top rk_client_evict_formal -G GUIDE=1 -G MIXED=1 -U SYNTHESIS -I . rk_ram_sp.v rk_ram_1r1w.v rk_fifo.v rk_fifo_ram.v rk_client_write_intake.v rk_client_issue.v rk_client_lookup.v rk_client_data.v rk_client_push.v rk_client_pipe.v rk_client_mshr.v rk_client_wbuf.v rk_popcount8.v rk_client_answer.v rk_client.v rk_client_formal.sv rk_client_evict_formal.sv
prep -top rk_client_evict_formal
flatten
chformal -cover -remove rk_client_evict_formal/u_formal.*
memory_map
opt -fast
opt_clean -purge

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
