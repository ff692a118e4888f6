[options]
mode prove
timeout 1500

[engines]
abc pdr

[script]
read_slang --top rk_fifo_shift_formal -G WIDTH=3 -G DEPTH=4 rk_fifo.v rk_fifo_shift.v rk_fifo_shift_formal.sv
prep -top rk_fifo_shift_formal

[files]
../../rtl/common/rk_fifo.v
rk_fifo_shift.v
rk_fifo_shift_formal.sv
