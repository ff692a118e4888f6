[options]
mode prove
timeout 1500

[engines]
abc pdr

[script]
read_slang --top rk_fifo_pair_formal -G WIDTH=3 -G DEPTH=8 rk_ram_1r1w.v rk_fifo_ram.v rk_fifo_ram_pair.v rk_fifo_pair_formal.sv
prep -top rk_fifo_pair_formal

[files]
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo_ram.v
../../rtl/common/rk_fifo_ram_pair.v
rk_fifo_pair_formal.sv
