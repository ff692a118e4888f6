FILTER_FILES := rtl/common.f dv/macros/macros.f dv/unit/filter/tb.f

TEST_GROUPS += filter filter_small

filter_TOP    := rk_filter_tb
filter_FILES  := $(FILTER_FILES)
filter_MODULE := test_filter
filter_DIR    := dv/unit/filter
filter_SEED   := 51

filter_small_TOP    := rk_filter_tb
filter_small_FILES  := dv/unit/filter/small.f $(FILTER_FILES)
filter_small_MODULE := test_filter_small
filter_small_DIR    := dv/unit/filter
filter_small_SEED   := 52
