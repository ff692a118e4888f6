LINK_FILES := rtl/common.f dv/macros/macros.f dv/unit/link/tb.f

TEST_GROUPS += link link_errors link_pack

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

link_pack_TOP    := rk_link_tb
link_pack_FILES  := $(LINK_FILES)
link_pack_MODULE := test_link_pack
link_pack_DIR    := dv/unit/link
link_pack_SEED   := 23

# Target (b), packed data efficiency, from the figures the group writes
.PHONY: figures-link-pack
figures-link-pack: run-link_pack
	@cat $(BUILD)/test/link_pack/figures.txt 2>/dev/null || { echo "FAIL link_pack: no figures written"; exit 1; }
	@$(PYTHON) dv/scripts/results.py $(BUILD)/test/link_pack
