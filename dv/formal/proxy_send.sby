[options]
mode prove
timeout 1500

[engines]
abc pdr

[script]
read_slang --top rk_proxy_send_formal -U SYNTHESIS -I . rk_ram_1r1w.v rk_proxy_send.v rk_proxy_send_formal.sv
prep -top rk_proxy_send_formal
opt_clean
opt_mem
memory_map
opt -fast
setundef -zero -init
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_1r1w.v
../../rtl/host/rk_proxy_send.v
rk_proxy_send_formal.sv
