+incdir+rtl/include
rtl/common/rk_ram_sp.v
rtl/common/rk_ram_sp_tiles.v
rtl/common/rk_ram_sp_macro.v
rtl/common/rk_ram_1r1w.v
rtl/common/rk_ram_1r1w_tiles.v
rtl/common/rk_ram_1r1w_macro.v
rtl/common/rk_fifo.v
rtl/common/rk_fifo_ram.v
rtl/common/rk_fifo_ram_pair.v
rtl/common/rk_arb_rr.v
rtl/common/rk_credit_counter.v
rtl/common/rk_popcount8.v
rtl/common/rk_agent_regs_counter.v
rtl/common/rk_agent_regs_log.v
rtl/common/rk_agent_regs.v
