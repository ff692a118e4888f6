[options]
mode prove
depth 4
timeout 1500

[engines]
smtbmc yices

[script]
read_slang --top rk_credit_counter_formal -G WIDTH=9 rk_credit_counter.v rk_credit_counter_formal.sv
prep -top rk_credit_counter_formal

[files]
../../rtl/common/rk_credit_counter.v
rk_credit_counter_formal.sv
