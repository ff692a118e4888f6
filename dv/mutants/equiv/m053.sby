# m053: the invalidation lock's reset value in the memory arbiter set to 1
#
# Run from the root of the mutant's copy, with the unchanged arbiter under
# build/equiv/gold. Both arbiters start from the same reset cycle and then take
# any inputs, rst_n included, and PDR proves their outputs equal in every
# later cycle. The engine's invalidation valid is held low in the cycle after
# each reset cycle, as rk_maint's reset gives it.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include --top rk_mem_arb gold.v
rename rk_mem_arb rk_mem_arb_gold
read_slang -I include --top rk_mem_arb gate.v
miter -equiv -flatten -make_outputs rk_mem_arb_gold rk_mem_arb miter
read_verilog -formal -I include rk_mem_arb_reset_miter.v
hierarchy -check -top rk_mem_arb_reset_miter
prep -top rk_mem_arb_reset_miter

[files]
gold.v build/equiv/gold/rtl/device/rk_mem_arb.v
gate.v rtl/device/rk_mem_arb.v
include/rk_defs.vh rtl/include/rk_defs.vh
dv/mutants/equiv/rk_mem_arb_reset_miter.v
