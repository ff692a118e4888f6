[options]
mode bmc
depth 18
timeout 1500

[engines]
abc bmc3

[script]
read_slang --top rk_link_formal -I . rk_ram_sp.v rk_crc32.v rk_link_tx.v rk_link_rx.v rk_link.v rk_link_formal.sv
prep -top rk_link_formal

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_sp.v
../../rtl/link/rk_crc32.v
../../rtl/link/rk_link_tx.v
../../rtl/link/rk_link_rx.v
../../rtl/link/rk_link.v
rk_link_formal.sv
