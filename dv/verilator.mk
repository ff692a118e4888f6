# Test groups under Verilator, for line and branch coverage

VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
VTEST := $(BUILD)/vtest
VTEST_JOBS ?= 2
VTEST_WALL_SECONDS ?= 900

# cocotb's paths, looked up once and only when a rule needs them
vtest_config = $(shell $(PYTHON) -m cocotb_tools.config $(1) 2>/dev/null)
VTEST_COCOTB_LIB = $(eval VTEST_COCOTB_LIB := $(call vtest_config,--lib-dir))$(VTEST_COCOTB_LIB)
VTEST_COCOTB_MAIN = $(eval VTEST_COCOTB_MAIN := $(call vtest_config,--share)/lib/verilator/verilator.cpp)$(VTEST_COCOTB_MAIN)
VTEST_LIBPYTHON = $(eval VTEST_LIBPYTHON := $(call vtest_config,--libpython))$(VTEST_LIBPYTHON)
VTEST_ENTRY = $(eval VTEST_ENTRY := $(call vtest_config,--pygpi-entry-point))$(VTEST_ENTRY)
VTEST_PYTHON_BIN = $(eval VTEST_PYTHON_BIN := $(call vtest_config,--python-bin))$(VTEST_PYTHON_BIN)

# Line coverage also counts each if, else and case arm, which gives the branches.
# Only the top's ports are made public, so the rest of the design stays optimized.
# Every C++ file is compiled on its own, with no grouping.
VTEST_FLAGS = --cc --exe --vpi --prefix Vtop -o Vtop \
	--timescale 1ns/1ps --assert --coverage-line \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	--output-groups 0 \
	-LDFLAGS "-Wl,-rpath,$(VTEST_COCOTB_LIB) -L$(VTEST_COCOTB_LIB) -lcocotbvpi_verilator"

# The model's hot code is compiled at -O1 rather than Verilator's -Os, under
# which the link CRC's XOR trees took minutes a file
VTEST_CXX_OPT := OPT_FAST=-O1

# The C++ is compiled by a make of our own, which takes its job slots from the
# calling make, or runs VTEST_JOBS compiles at a time when there are none
vtest_make_jobs = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(VTEST_JOBS))

# Groups with the same top and files share one model, named after the first of them
vtest_empty :=
vtest_space := $(vtest_empty) $(vtest_empty)
define vtest_assign_model
vtest_key := vtest_first_$$(subst $$(vtest_space),+,$$(strip $$($(1)_TOP) $$($(1)_FILES)))
$$(if $$($$(vtest_key)),,$$(eval $$(vtest_key) := $(1)))
$(1)_VMODEL := $(VTEST)/model/$$($$(vtest_key))
endef
$(foreach group,$(TEST_GROUPS),$(eval $(call vtest_assign_model,$(group))))
VTEST_MODELS := $(sort $(foreach group,$(TEST_GROUPS),$($(group)_VMODEL)))

# File lists are flattened and repeats dropped, because Verilator rejects a
# bind read twice where both builds list the same files
vtest_flatten = $(foreach item,$(filter-out -f,$(1)),$(if $(filter %.f,$(item)),$(call vtest_flatten,$(file < $(item))),$(item)))
vtest_unique = $(if $(1),$(firstword $(1)) $(call vtest_unique,$(filter-out $(firstword $(1)),$(1))))

define vtest_model_rule
$(2)/Vtop: FORCE
	@mkdir -p $(2)
	@rm -f $(2)/Vtop $(2)/Vtop.mk
	@printf '`verilator_config\npublic_flat_rw -module "%s" -var "*"\n' $($(1)_TOP) > $(2)/public.vlt
	@echo "verilate $($(1)_TOP) for $(1)"
	@date +%s > $(2)/build.start
	@$(VERILATOR) $$(VTEST_FLAGS) -Mdir $(2) --top-module $($(1)_TOP) $(2)/public.vlt dv/vtest_public.vlt \
		+define+RK_VTEST_TOP=$($(1)_TOP) dv/rk_vtest_start.sv \
		$(call vtest_unique,$(call vtest_flatten,rtl/checkers.f $($(1)_FILES))) $$(VTEST_COCOTB_MAIN) > $(2)/build.log 2>&1 || \
		rm -f $(2)/Vtop.mk
	+@if [ -f $(2)/Vtop.mk ]; then \
		$(MAKE) --no-print-directory $$(vtest_make_jobs) -C $(2) -f Vtop.mk $(VTEST_CXX_OPT) >> $(2)/build.log 2>&1 || rm -f $(2)/Vtop; \
	fi
	@echo $$$$(( $$$$(date +%s) - $$$$(cat $(2)/build.start) )) > $(2)/build.seconds
	@[ -x $(2)/Vtop ] || grep -m5 -e '%Error' -e 'error:' $(2)/build.log; true
endef

define vtest_group_rules
.PHONY: vrun-$(1) vtest-$(1)
vrun-$(1): $(if $(VTEST_BUILT),,$($(1)_VMODEL)/Vtop)
	@rm -rf $(VTEST)/$(1)
	@mkdir -p $(VTEST)/$(1)
	@echo "vtest $(1)"
	@cp $($(1)_VMODEL)/build.seconds $(VTEST)/$(1)/build.seconds
	@if [ ! -x $($(1)_VMODEL)/Vtop ]; then \
		cp $($(1)_VMODEL)/build.log $(VTEST)/$(1)/sim.log; echo 1 > $(VTEST)/$(1)/sim.rc; \
	else \
		start=$$$$(date +%s); \
		timeout $(VTEST_WALL_SECONDS) env COCOTB_TEST_MODULES=$($(1)_MODULE) COCOTB_TOPLEVEL=$($(1)_TOP) \
		COCOTB_RANDOM_SEED=$(or $($(1)_SEED),1) COCOTB_RESULTS_FILE=$(CURDIR)/$(VTEST)/$(1)/results.xml \
		PYGPI_PYTHON_BIN=$$(VTEST_PYTHON_BIN) GPI_USERS='$$(VTEST_LIBPYTHON);$$(VTEST_ENTRY)' \
		PYTHONPATH=$(CURDIR)/$($(1)_DIR):$(CURDIR)/dv:$(CURDIR)/dv/scripts:$(CURDIR) \
		$($(1)_VMODEL)/Vtop +verilator+rand+reset+2 +verilator+seed+$(or $($(1)_SEED),1) \
		+verilator+coverage+file+$(CURDIR)/$(VTEST)/$(1)/coverage.dat > $(VTEST)/$(1)/sim.log 2>&1; \
		echo $$$$? > $(VTEST)/$(1)/sim.rc; echo $$$$(( $$$$(date +%s) - start )) > $(VTEST)/$(1)/run.seconds; \
	fi

vtest-$(1): vrun-$(1)
	@$(PYTHON) dv/scripts/results.py $(VTEST)/$(1)
endef

$(foreach group,$(TEST_GROUPS),$(eval $(call vtest_group_rules,$(group))))
$(foreach group,$(TEST_GROUPS),$(if $(filter $(VTEST)/model/$(group),$($(group)_VMODEL)),\
	$(eval $(call vtest_model_rule,$(group),$($(group)_VMODEL)))))

# Each model is built and its groups then run by a make of their own, all in
# one job, so the groups start as soon as their model is ready. As
# prerequisites of vtest they would wait until make had started every other
# model. Models go in the order of their longest groups.
vtest_groups_of = $(foreach group,$(TEST_ORDER),$(if $(filter $(1),$($(group)_VMODEL)),$(group)))
vtest_first = $(if $(1),$(firstword $(1)) $(call vtest_first,$(filter-out $(firstword $(1)),$(1))))
VTEST_ORDER := $(call vtest_first,$(foreach group,$(TEST_ORDER),$($(group)_VMODEL)))

define vtest_chain_rules
.PHONY: vmodel-$(notdir $(1))
vmodel-$(notdir $(1)):
	+@$(MAKE) --no-print-directory $(1)/Vtop
	+@$(MAKE) --no-print-directory VTEST_BUILT=1 $(addprefix vrun-,$(call vtest_groups_of,$(1)))
endef

$(foreach model,$(VTEST_MODELS),$(eval $(call vtest_chain_rules,$(model))))

.PHONY: vtest coverage-report coverage FORCE
FORCE:

vtest: $(addprefix vmodel-,$(notdir $(VTEST_ORDER)))
	@for group in $(TEST_GROUPS); do \
		printf '%-16s build %4ss  run %4ss\n' $$group $$(cat $(VTEST)/$$group/build.seconds || echo -) $$(cat $(VTEST)/$$group/run.seconds || echo -); \
	done 2> /dev/null
	@$(PYTHON) dv/scripts/results.py --summary $(addprefix $(VTEST)/,$(TEST_GROUPS))

# Lines and branches per RTL unit, over the coverage of every group
VTEST_DATA := $(addsuffix /coverage.dat,$(addprefix $(VTEST)/,$(TEST_GROUPS)))

coverage-report:
	@missing=$$(for data in $(VTEST_DATA); do [ -s $$data ] || echo $$data; done); \
		if [ -n "$$missing" ]; then echo "FAIL coverage-report: no coverage data in" $$missing; exit 1; fi
	@$(VERILATOR_COVERAGE) --write $(VTEST)/coverage.dat $(VTEST_DATA)
	@$(VERILATOR_COVERAGE) --write-info $(VTEST)/coverage.info $(VTEST)/coverage.dat
	@$(PYTHON) dv/scripts/coverage_units.py $(VTEST)/coverage.dat \
		--units dv/coverage/units.txt --exclusions dv/coverage/exclusions.txt --holes $(VTEST)/coverage_holes.txt

# Cover points of every group merged, failing on a bin neither hit nor listed in the test plan
.PHONY: cover-bins
cover-bins:
	@$(PYTHON) dv/scripts/cover_bins.py --plan doc/verification.rst $(addprefix $(VTEST)/,$(TEST_GROUPS))

# Every group under Verilator, then both reports, each of which can fail the target
coverage: vtest
	@status=0; \
		$(MAKE) --no-print-directory coverage-report || status=1; \
		$(MAKE) --no-print-directory cover-bins || status=1; \
		exit $$status
