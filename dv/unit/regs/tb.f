+incdir+rtl/include
dv/unit/regs/rk_regs_tb.sv
