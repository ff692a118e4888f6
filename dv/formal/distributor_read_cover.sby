[options]
mode cover
depth 20
timeout 1500

[engines]
smtbmc yices

[script]
read_slang --top rk_distributor_read_formal -D COVER -I . rk_ram_1r1w.v rk_fifo.v rk_fifo_ram.v rk_fifo_ram_pair.v rk_distributor_read.v rk_distributor_waiters_formal.sv rk_distributor_read_formal.sv
prep -top rk_distributor_read_formal

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo.v
../../rtl/common/rk_fifo_ram.v
../../rtl/common/rk_fifo_ram_pair.v
../../rtl/device/rk_distributor_read.v
rk_distributor_waiters_formal.sv
rk_distributor_read_formal.sv
