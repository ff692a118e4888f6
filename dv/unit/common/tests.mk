TEST_GROUPS += common
common_TOP    := rk_common_tb
common_FILES  := rtl/common.f rtl/checkers.f dv/unit/common/tb.f
common_MODULE := test_common
common_DIR    := dv/unit/common
common_SEED   := 1
