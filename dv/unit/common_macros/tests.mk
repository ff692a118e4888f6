TEST_GROUPS += common_macros
common_macros_TOP    := rk_common_tb
common_macros_FILES  := rtl/common.f dv/unit/common_macros/tb.f
common_macros_MODULE := test_common
common_macros_DIR    := dv/unit/common
common_macros_SEED   := 2
