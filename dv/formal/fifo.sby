[options]
mode prove
timeout 1500

[engines]
abc pdr

[script]
read_slang --top rk_fifo_formal -G RAM=0 -G WIDTH=3 -G DEPTH=5 rk_ram_1r1w.v rk_fifo.v rk_fifo_formal.sv
prep -top rk_fifo_formal

[files]
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo.v
rk_fifo_formal.sv
