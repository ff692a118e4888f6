LINK_FILES := rtl/common.f dv/macros/macros.f dv/unit/link/tb.f

TEST_GROUPS += link link_errors

link_TOP    := rk_link_tb
link_FILES  := $(LINK_FILES)
link_MODULE := test_link
link_DIR    := dv/unit/link
link_SEED   := 21

link_errors_TOP    := rk_link_tb
link_errors_FILES  := $(LINK_FILES)
link_errors_MODULE := test_link_errors
link_errors_DIR    := dv/unit/link
link_errors_SEED   := 22
