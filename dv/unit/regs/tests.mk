TEST_GROUPS += regs
regs_TOP    := rk_regs_tb
regs_FILES  := rtl/common.f dv/unit/regs/tb.f
regs_MODULE := test_regs
regs_DIR    := dv/unit/regs
regs_SEED   := 41
