[options]
mode prove
depth 10
timeout 1500

[engines]
smtbmc yices

[script]
read_slang --top rk_filter_pipe_formal -D ORDER -I . rk_ram_sp.v rk_fifo_ram.v rk_ram_1r1w.v rk_filter_pipe.v rk_filter_pipe_formal.sv
prep -top rk_filter_pipe_formal

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_sp.v
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo_ram.v
../../rtl/device/rk_filter_pipe.v
rk_filter_pipe_formal.sv
