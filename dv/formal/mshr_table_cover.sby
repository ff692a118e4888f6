[options]
mode cover
depth 16
timeout 1500

[engines]
smtbmc yices

[script]
read_slang --top rk_mshr_table_formal -I . -G MSHRS=2 -G WAITERS=2 rk_mshr_table.v rk_mshr_table_formal.sv
prep -top rk_mshr_table_formal

[files]
../../rtl/include/rk_defs.vh
../../rtl/device/rk_mshr_table.v
rk_mshr_table_formal.sv
