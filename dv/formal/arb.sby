[options]
mode prove
timeout 1500

[engines]
abc pdr

[script]
read_slang --top rk_arb_rr_formal -G N=5 rk_arb_rr.v rk_arb_rr_formal.sv
prep -top rk_arb_rr_formal

[files]
../../rtl/common/rk_arb_rr.v
rk_arb_rr_formal.sv
