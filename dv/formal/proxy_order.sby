[options]
mode bmc
depth 14
timeout 1500

[engines]
abc bmc3

[script]
read_slang --top rk_proxy_formal -U SYNTHESIS -I . rk_fifo.v rk_fifo_ram.v rk_ram_1r1w.v rk_arb_rr.v rk_fabric_credit_return.v rk_proxy_tags.v rk_proxy_pick.v rk_proxy_send.v rk_proxy_deliver.v rk_host_recall.v rk_proxy.v rk_proxy_order_checker.sv rk_proxy_order_binds.sv rk_proxy_formal.sv
prep -top rk_proxy_formal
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
../../rtl/common/rk_fifo.v
../../rtl/common/rk_fifo_ram.v
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_arb_rr.v
../../rtl/host/rk_fabric_credit_return.v
../../rtl/host/rk_proxy_tags.v
../../rtl/host/rk_proxy_pick.v
../../rtl/host/rk_proxy_send.v
../../rtl/host/rk_proxy_deliver.v
../../rtl/host/rk_host_recall.v
../../rtl/host/rk_proxy.v
../../rtl/checkers/rk_proxy_order_checker.sv
../../rtl/checkers/rk_proxy_order_binds.sv
rk_proxy_formal.sv
