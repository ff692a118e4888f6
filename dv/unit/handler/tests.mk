HANDLER_FILES := rtl/device_agent.f dv/macros/macros.f dv/unit/handler/tb.f

TEST_GROUPS += handler

handler_TOP    := rk_handler_tb
handler_FILES  := $(HANDLER_FILES)
handler_MODULE := test_handler
handler_DIR    := dv/unit/handler
handler_SEED   := 71
