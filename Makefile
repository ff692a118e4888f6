# Rapakivi-C2C build, lint and test targets, run from the repository root.
# Tool commands live in tools/tools.mk.

SHELL := /bin/bash
PYTHON ?= python3
BUILD := build
# A hang ends at the testbench's cycle watchdog. The wall-clock limit only stops a
# simulator that no longer advances, and is long enough for the slowest
# loopback group on a fully loaded machine.
SIM_WALL_SECONDS ?= 900

MACRO_MODELS := $(sort $(wildcard dv/macros/*.v))
MACRO_NAMES := $(basename $(notdir $(wildcard dv/macros/fake*.v)))

include tools/tools.mk

# Shipped builds
BUILDS := device_agent host_agent
device_agent_TOP := rk_device_agent
host_agent_TOP := rk_host_agent

.PHONY: all ci lint lint-common lint-checkers test elab elab-common model formal coverage mutants synth pnr gates clean
all: ci

# Test groups
TEST_GROUPS :=
include $(sort $(shell find dv -name tests.mk -not -path '*/build/*'))

file_args = $(foreach item,$(1),$(if $(filter %.f,$(item)),-f $(item),$(item)))

define group_rules
.PHONY: run-$(1) test-$(1)
run-$(1):
	@rm -rf $(BUILD)/test/$(1)
	@mkdir -p $(BUILD)/test/$(1)
	@echo "test $(1)"
	@timeout $(SIM_WALL_SECONDS) $(call sim_cocotb,$($(1)_TOP),$(call file_args,rtl/checkers.f $($(1)_FILES)),$(or $($(1)_SEED),1),$($(1)_MODULE),$(CURDIR)/$($(1)_DIR):$(CURDIR)/dv:$(CURDIR)/dv/scripts:$(CURDIR),$(BUILD)/test/$(1)/results.xml) \
		> $(BUILD)/test/$(1)/sim.log 2>&1; echo $$$$? > $(BUILD)/test/$(1)/sim.rc

test-$(1): run-$(1)
	@$(PYTHON) dv/scripts/results.py $(BUILD)/test/$(1)
endef

$(foreach group,$(TEST_GROUPS),$(eval $(call group_rules,$(group))))

# Groups that ran longest, started first here and under Verilator
TEST_FIRST := $(filter $(TEST_GROUPS),reduced_gpu_memory top_gpu_memory handler top_corners top_ring reduced_ring)
TEST_ORDER := $(TEST_FIRST) $(filter-out $(TEST_FIRST),$(TEST_GROUPS))

test: $(addprefix run-,$(TEST_ORDER))
	@$(PYTHON) dv/scripts/results.py --summary $(addprefix $(BUILD)/test/,$(TEST_GROUPS))

# Random groups on further seeds with longer runs, outside CI. The groups that
# measure a target run on their CI seed only.
REGRESS_GROUPS ?= $(filter-out perf_% %_perf link_pack common_macros,$(TEST_GROUPS))
REGRESS_SEEDS ?= 20
REGRESS_FIRST ?= 1
REGRESS_SCALE ?= 2
REGRESS_JOBS ?= 2
REGRESS_HOURS ?= 0

.PHONY: regress
regress:
	$(PYTHON) dv/scripts/regress.py --seeds $(REGRESS_SEEDS) --first $(REGRESS_FIRST) --scale $(REGRESS_SCALE) --jobs $(REGRESS_JOBS) --hours $(REGRESS_HOURS) \
		--build $(BUILD)/regress $(foreach group,$(REGRESS_GROUPS),$(group):$(or $($(group)_SEED),1))

# The same groups under Verilator, for coverage (make vtest, make coverage-report)
include dv/verilator.mk

# Lint
VERILATOR_LINT := verilator --lint-only --quiet -Wall --assert rtl/lint/waivers.vlt
COMMON_CHECKERS := rtl/checkers/rk_valid_ready_checker.sv rtl/checkers/rk_fifo_checker.sv \
	rtl/checkers/rk_fifo_pair_checker.sv \
	rtl/checkers/rk_credit_checker.sv rtl/checkers/rk_arb_checker.sv rtl/checkers/rk_apb_checker.sv \
	rtl/checkers/rk_agent_regs_checker.sv \
	rtl/checkers/rk_common_binds.sv
COMMON_TOPS := rk_ram_sp rk_ram_1r1w rk_fifo rk_fifo_ram rk_fifo_ram_pair rk_arb_rr rk_credit_counter rk_popcount8 rk_agent_regs

lint-common:
	@set -e; for top in $(COMMON_TOPS); do \
		echo "lint $$top"; \
		$(VERILATOR_LINT) -f rtl/common.f -f rtl/checkers.f --top-module $$top; \
		$(VERILATOR_LINT) +define+SYNTHESIS -f rtl/common.f -f dv/macros/macros.f --top-module $$top; \
		slang -q -f rtl/common.f $(COMMON_CHECKERS) --top $$top; \
	done

define lint_rules
.PHONY: lint-$(1)
lint-$(1):
	@echo "lint $(1)"
	$(VERILATOR_LINT) -f rtl/$(1).f --top-module $($(1)_TOP)
	$(VERILATOR_LINT) -f rtl/$(1).f -f rtl/checkers.f --top-module $($(1)_TOP)
	slang -q -f rtl/$(1).f --top $($(1)_TOP)
endef

$(foreach build,$(BUILDS),$(eval $(call lint_rules,$(build))))

# Checkers are linted once over both builds, so every bind finds its target
lint-checkers:
	@mkdir -p $(BUILD)/lint
	@awk '!seen[$$0]++' $(foreach build,$(BUILDS),rtl/$(build).f) rtl/checkers.f > $(BUILD)/lint/all.f
	slang -q -f $(BUILD)/lint/all.f $(foreach build,$(BUILDS),--top $($(build)_TOP))

lint: lint-common $(addprefix lint-,$(BUILDS)) lint-checkers

# Elaboration in synthesis
define elab_rules
.PHONY: elab-$(1)
elab-$(1):
	@echo "elab $(1)"
	$(call elab_build,$($(1)_TOP),rtl/$(1).f)
endef

$(foreach build,$(BUILDS),$(eval $(call elab_rules,$(build))))

elab: elab-common $(addprefix elab-,$(BUILDS))

elab-common:
	@set -e; for top in $(COMMON_TOPS); do echo "elab $$top"; $(call elab_build,$$top,rtl/common.f); done

model:
	$(MAKE) -C dv/protocol

# Formal proofs, one job per dv/formal/*.sby. A job passes only when its
# status is PASS, so a timeout, an error or UNKNOWN fails it.
FORMAL_JOBS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_SECONDS ?= 1800

define formal_rules
.PHONY: formal-$(1)
formal-$(1):
	@rm -rf $(BUILD)/formal/$(1)
	@mkdir -p $(BUILD)/formal
	@cd dv/formal && timeout $(FORMAL_SECONDS) sby -f -d $(CURDIR)/$(BUILD)/formal/$(1) $(1).sby \
		> $(CURDIR)/$(BUILD)/formal/$(1).log 2>&1; \
	status=$$$$(cat $(CURDIR)/$(BUILD)/formal/$(1)/status 2>/dev/null); \
	echo "formal $(1): $$$${status:-no status}"; \
	[ "$$$${status%% *}" = PASS ] || { tail -20 $(CURDIR)/$(BUILD)/formal/$(1).log; false; }
endef

$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rules,$(job))))

# Jobs that ran for about ten minutes each, started ahead of the rest
FORMAL_FIRST := $(filter $(FORMAL_JOBS),client_evict_cover client_owner client_owner_cover client_mshr_bounded client_evict)

formal: $(addprefix formal-,$(FORMAL_FIRST) $(filter-out $(FORMAL_FIRST),$(FORMAL_JOBS)))
	@[ -n "$(FORMAL_JOBS)" ] || { echo "no formal jobs in dv/formal"; false; }

# Synthesis at full size, and layout of a whole build at the reduced size of
# its config.mk (not part of make pnr while the builds exceed one layout run)
FLOW_HOME ?= /opt/orfs/flow
flow_var = $(shell $(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk print-$(2) 2>/dev/null | sed -n 's/^$(2): //p')
pnr_params = $(shell echo $(call flow_var,$(1),VERILOG_TOP_PARAMS) | \
	awk '{ for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1) }')

define layout_rules
.PHONY: synth-$(1) pnr-$(1)
synth-$(1):
	@rm -rf $(BUILD)/synth/$(1)
	@mkdir -p $(BUILD)/synth/$(1)
	$$(call synth_build,$($(1)_TOP),rtl/$(1).f,syn/rk_agent.sdc,,$$(call flow_var,$(1),LIB_FILES),$$(call flow_var,$(1),DONT_USE_CELLS),$(BUILD)/synth/$(1))
	$(PYTHON) syn/synth_report.py $(BUILD)/synth/$(1)

# A whole agent's equivalence check searched for up to 11 minutes on a
# loaded machine, over half the default budget
pnr-$(1): EQUIV_SECONDS = 3600

pnr-$(1):
	@rm -rf $(BUILD)/pnr/$(1)
	@mkdir -p $(BUILD)/pnr/$(1)/synth
	$$(call synth_build,$($(1)_TOP),rtl/$(1).f,syn/rk_agent.sdc,$$(call pnr_params,$(1)),$$(call flow_var,$(1),LIB_FILES),$$(call flow_var,$(1),DONT_USE_CELLS),$(BUILD)/pnr/$(1)/synth)
	$$(call pnr_build,$(CURDIR)/syn/$(1)/config.mk,$(CURDIR)/$(BUILD)/pnr/$(1)/flow,$(CURDIR)/$(BUILD)/pnr/$(1)/synth/netlist.v) \
		> $(BUILD)/pnr/$(1)/flow.log 2>&1 || { tail -30 $(BUILD)/pnr/$(1)/flow.log; false; }
	( $$(call equiv_build,$($(1)_TOP),rtl/$(1).f,$$(call pnr_params,$(1)),$(BUILD)/pnr/$(1)/flow/results/asap7/$($(1)_TOP)/base/6_final.v,$(BUILD)/pnr/$(1)/synth/stages,$(BUILD)/pnr/$(1)/equiv,$$(call flow_var,$(1),LIB_FILES)) ) \
		> $(BUILD)/pnr/$(1)/equiv.log 2>&1; echo $$$$? > $(BUILD)/pnr/$(1)/equiv.rc
	$(PYTHON) syn/report.py $(BUILD)/pnr/$(1)/flow $($(1)_TOP) --synth $(BUILD)/pnr/$(1)/synth --equiv $(BUILD)/pnr/$(1)/equiv.rc
endef

$(foreach build,$(BUILDS),$(eval $(call layout_rules,$(build))))

# The host agent's synthesis also reports the paths of the client's write intake,
# and the device agent's the worst path into each unit
synth-host_agent: SYNTH_EXTRA := syn/host_agent_paths.tcl
synth-device_agent: SYNTH_EXTRA := syn/device_agent_paths.tcl

synth: $(addprefix synth-,$(BUILDS))

# Layout unit by unit at full size or near it, beside the whole agents at
# reduced sizes. Every unit is laid out from syn/unit/config.mk and the
# agents' SDC.
PNR_UNITS := rk_link rk_packer rk_fabric_port rk_agent_regs rk_filter
rk_link_LIST := host_agent
rk_packer_LIST := host_agent
rk_fabric_port_LIST := host_agent
rk_agent_regs_LIST := host_agent
rk_filter_LIST := device_agent
rk_filter_PARAMS := ENTRIES 1024

# Units of the device agent, at the sizes of its whole-agent layout
PNR_UNITS += rk_maint rk_mem_arb rk_host_handler rk_coalescer rk_distributor rk_link_port
rk_link_port_LIST := device_agent

# Units of the host agent
PNR_UNITS += rk_host_recall rk_proxy
rk_host_recall_LIST := host_agent
rk_proxy_LIST := host_agent
PNR_UNITS += rk_client
rk_client_LIST := host_agent
rk_client_PARAMS := CACHE_BYTES 65536 MSHRS 64 WRITEBACK_ENTRIES 16
rk_client_HOLD_MARGIN := 20
# Hold into the client's tiles is repaired again on the routed wires, as in the whole agents
rk_client_ROUTED_REPAIR := 1
rk_maint_LIST := device_agent
rk_mem_arb_LIST := device_agent
rk_mem_arb_UTILIZATION := 2
rk_host_handler_LIST := device_agent
rk_host_handler_PARAMS := TRACKERS 32 FILTER_ENTRIES 1024
rk_coalescer_LIST := device_agent
rk_coalescer_PARAMS := MSHRS 64 WAITERS 256
rk_distributor_LIST := device_agent
rk_distributor_PARAMS := MSHRS 64 WAITERS 256
# The routed wires to the register files can cost a write pin a few ps of hold at BC
rk_distributor_ROUTED_REPAIR := 1

unit_flow_var = $(shell RK_UNIT=$(1) RK_UNIT_LIST=$($(1)_LIST) RK_UNIT_PARAMS='$($(1)_PARAMS)' RK_UNIT_UTILIZATION=$($(1)_UTILIZATION) RK_UNIT_HOLD_MARGIN=$($(1)_HOLD_MARGIN) RK_UNIT_ROUTED_REPAIR=$($(1)_ROUTED_REPAIR) \
	$(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/unit/config.mk print-$(2) 2>/dev/null | sed -n 's/^$(2): //p')
unit_params = $(shell echo $($(1)_PARAMS) | \
	awk '{ for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1) }')

define unit_layout_rules
.PHONY: pnr-$(1)
pnr-$(1):
	@rm -rf $(BUILD)/pnr/$(1)
	@mkdir -p $(BUILD)/pnr/$(1)/synth
	$$(call synth_build,$(1),rtl/$($(1)_LIST).f,syn/rk_agent.sdc,$$(call unit_params,$(1)),$$(call unit_flow_var,$(1),LIB_FILES),$$(call unit_flow_var,$(1),DONT_USE_CELLS),$(BUILD)/pnr/$(1)/synth)
	RK_UNIT=$(1) RK_UNIT_LIST=$($(1)_LIST) RK_UNIT_PARAMS='$($(1)_PARAMS)' RK_UNIT_UTILIZATION=$($(1)_UTILIZATION) RK_UNIT_HOLD_MARGIN=$($(1)_HOLD_MARGIN) RK_UNIT_ROUTED_REPAIR=$($(1)_ROUTED_REPAIR) \
		$$(call pnr_build,$(CURDIR)/syn/unit/config.mk,$(CURDIR)/$(BUILD)/pnr/$(1)/flow,$(CURDIR)/$(BUILD)/pnr/$(1)/synth/netlist.v) \
		> $(BUILD)/pnr/$(1)/flow.log 2>&1 || { tail -30 $(BUILD)/pnr/$(1)/flow.log; false; }
	( $$(call equiv_build,$(1),rtl/$($(1)_LIST).f,$$(call unit_params,$(1)),$(BUILD)/pnr/$(1)/flow/results/asap7/$(1)/base/6_final.v,$(BUILD)/pnr/$(1)/synth/stages,$(BUILD)/pnr/$(1)/equiv,$$(call unit_flow_var,$(1),LIB_FILES)) ) \
		> $(BUILD)/pnr/$(1)/equiv.log 2>&1; echo $$$$? > $(BUILD)/pnr/$(1)/equiv.rc
	$(PYTHON) syn/report.py $(BUILD)/pnr/$(1)/flow $(1) --synth $(BUILD)/pnr/$(1)/synth --equiv $(BUILD)/pnr/$(1)/equiv.rc
endef

$(foreach unit,$(PNR_UNITS),$(eval $(call unit_layout_rules,$(unit))))

# Synthesis of one unit alone at full size, with the library and SDC of the
# layouts, for timing a unit apart from the rest of its build
SYNTH_UNITS := $(PNR_UNITS)

define unit_synth_rules
.PHONY: synth-unit-$(1)
synth-unit-$(1):
	@rm -rf $(BUILD)/synth/$(1)
	@mkdir -p $(BUILD)/synth/$(1)
	$$(call synth_build,$(1),rtl/$($(1)_LIST).f,syn/rk_agent.sdc,,$$(call unit_flow_var,$(1),LIB_FILES),$$(call unit_flow_var,$(1),DONT_USE_CELLS),$(BUILD)/synth/$(1))
	$(PYTHON) syn/synth_report.py $(BUILD)/synth/$(1)
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call unit_synth_rules,$(unit))))

pnr: $(addprefix pnr-,$(PNR_UNITS))

# Gate-level loopback (make gates, not part of ci). Both agents are
# synthesized at the sizes of their layout config.mk and run in place of the
# RTL in the first test of top_reads, from X and with zero delay. The run
# fails on a failed test or on a control output that is unknown after reset.
GATES_TEST := single_sector_reads
GATES_SEED := 11
GATES_WALL_SECONDS ?= 5400

# The gate run is slow and its memory grows with the run, so the read count is
# scaled down (RK_TEST_SCALE 0.2 gives 60 reads in about 250 cycles)
GATES_SCALE ?= 0.2
GATE_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Parameters the loopback testbench also sets, which the netlists keep at
# their defaults
device_agent_GATE_PARAMS := RECALL_TRACKERS=32

define gate_rules
$(BUILD)/gates/$(1)/synth/netlist.v:
	@rm -rf $(BUILD)/gates/$(1)
	@mkdir -p $(BUILD)/gates/$(1)/synth
	$$(call synth_build,$($(1)_TOP),rtl/$(1).f,syn/rk_agent.sdc,$$(call pnr_params,$(1)),$$(call flow_var,$(1),LIB_FILES),$$(call flow_var,$(1),DONT_USE_CELLS),$(BUILD)/gates/$(1)/synth)

$(BUILD)/gates/$(1)/wrapper.sv: $(BUILD)/gates/$(1)/synth/netlist.v dv/gates/wrap.py
	$(PYTHON) dv/gates/wrap.py $$< $($(1)_TOP) $(BUILD)/gates/$(1) $$(call pnr_params,$(1)) $($(1)_GATE_PARAMS)
endef

$(foreach build,$(BUILDS),$(eval $(call gate_rules,$(build))))

GATES_FILES = +incdir+rtl/include $(GATE_CELL_MODELS) -f dv/macros/macros.f \
	$(foreach build,$(BUILDS),$(BUILD)/gates/$(build)/netlist.v $(BUILD)/gates/$(build)/wrapper.sv) -f dv/top/tb.f

.PHONY: gates
gates: $(foreach build,$(BUILDS),$(BUILD)/gates/$(build)/wrapper.sv)
	@rm -rf $(BUILD)/gates/loopback
	@mkdir -p $(BUILD)/gates/loopback
	@echo "gates loopback $(GATES_TEST)"
	@RK_TEST_SCALE=$(GATES_SCALE) timeout $(GATES_WALL_SECONDS) $(call sim_gates,tb_loopback,$(GATES_FILES),$(GATES_SEED),test_reads,$(CURDIR)/dv/top:$(CURDIR)/dv:$(CURDIR)/dv/scripts:$(CURDIR),$(BUILD)/gates/loopback/results.xml,$(GATES_TEST),$(call pnr_params,device_agent) $(call pnr_params,host_agent)) \
		> $(BUILD)/gates/loopback/sim.log 2>&1; echo $$? > $(BUILD)/gates/loopback/sim.rc
	@$(PYTHON) dv/scripts/results.py $(BUILD)/gates/loopback

clean:
	rm -rf $(BUILD)/test $(BUILD)/regress $(BUILD)/vtest $(BUILD)/lint $(BUILD)/formal $(BUILD)/mutants $(BUILD)/synth $(BUILD)/pnr $(BUILD)/gates

# Mutants of the enabled units, each run in a copy under build/mutants. Under
# make -j the rows take their slots from make's job server.
MUTANT_JOBS ?= 2
mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS)

# Self-tests of the Python models of the agents and the host fabric
.PHONY: model-tests
model-tests:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests dv/fabric/tests

# make comes back to a target whose prerequisite was still building only once
# it has started every other target it can. The checks other than coverage run
# in a make of their own, so that neither side holds back the other, and the
# longest proofs start first. That make starts the mutants and the longest
# groups next.
.PHONY: ci-checks
ci-checks:
	+@$(MAKE) --no-print-directory mutants test $(addprefix formal-,$(filter-out $(FORMAL_FIRST),$(FORMAL_JOBS))) lint elab model-tests
	@[ -n "$(FORMAL_JOBS)" ] || { echo "no formal jobs in dv/formal"; false; }

ci: $(addprefix formal-,$(FORMAL_FIRST)) ci-checks coverage
