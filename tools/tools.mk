# Commands of the simulator, synthesis, router and equivalence checker.
# The Makefile calls these by name and holds no tool option of its own.

# Simulator (Poppy) running cocotb through VPI
SIMULATOR := poppy
COCOTB_VPI := $(shell cocotb-config --lib-name-path vpi icarus 2>/dev/null)
COCOTB_LIBPYTHON := $(shell $(PYTHON) -m cocotb_tools.config --libpython 2>/dev/null)
COCOTB_ENTRY := $(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)
PYTHON_BIN := $(shell $(PYTHON) -c 'import sys; print(sys.executable)' 2>/dev/null)

# $(call sim_cocotb,top,file arguments,seed,test module,python path,results file)
# Registers start from a random state drawn from the seed, and assertions are on.
# The first failed assertion or $error ends the run, which fails the group.
sim_cocotb = env COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(1) COCOTB_RANDOM_SEED=$(3) \
	COCOTB_RESULTS_FILE=$(6) PYGPI_PYTHON_BIN=$(PYTHON_BIN) \
	GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)' PYTHONPATH=$(5) \
	$(SIMULATOR) sim --top $(1) --timescale 1ns/1ps -vpi $(COCOTB_VPI) \
	--seed $(3) --two-state=random:$(3) --two-state-module $(1) \
	--threads 1 --build-threads 2 --stop-after-errors 1 $(2)

# Gate netlists in the same testbenches. Registers start at X, with no
# two-state draw, and the cells' specify blocks are off, so the run is
# zero-delay. Only the tests named by the filter run.
# $(call sim_gates,top,file arguments,seed,test module,python path,results file,test filter,top parameters NAME=VALUE)
sim_gates = env COCOTB_TEST_MODULES=$(4) COCOTB_TEST_FILTER='$(7)' COCOTB_TOPLEVEL=$(1) COCOTB_RANDOM_SEED=$(3) \
	COCOTB_RESULTS_FILE=$(6) PYGPI_PYTHON_BIN=$(PYTHON_BIN) \
	GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)' PYTHONPATH=$(5) \
	$(SIMULATOR) sim --top $(1) --timescale 1ns/1ps -vpi $(COCOTB_VPI) \
	--seed $(3) -nospecify --public-depth 1 $(addprefix -G ,$(8)) \
	--threads 1 --build-threads 2 --stop-after-errors 1 $(2)

# Synthesis lint (elab): no latch, combinational loop, undriven or multiply
# driven net. Macro models are trusted and kept as black boxes.
# $(call elab_build,top,file list)
elab_build = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_NAMES)) -f $(2)

# Synthesis (gatesyn) of one build into a gate netlist, with its timing and
# size reports, by tools/synth.tcl
# $(call synth_build,top,file list,sdc,top parameters NAME=VALUE,libraries,dont-use patterns,output folder)
# Libraries go slow corner first and macros last, since the first one sets the
# units. The macro libraries give the RAM tiles, so their models are not read.
SYNTH_THREADS ?= 2
# SYNTH_EXTRA names a Tcl file of further reports (tools/synth.tcl extra=).
synth_build = gatesyn tools/synth.tcl top=$(1) list=$(2) sdc=$(3) out=$(7) threads=$(SYNTH_THREADS) \
	$(addprefix extra=,$(SYNTH_EXTRA)) \
	$(addprefix param=,$(4)) $(addprefix lib=,$(5)) $(foreach pattern,$(6),'dont_use=$(pattern)') \
	> $(7)/synth.log 2>&1 || { tail -20 $(7)/synth.log; false; }

# Layout: the stock OpenROAD flow, with laypnr as its OpenROAD and the
# synthesized netlist in place of the flow's own synthesis
# $(call pnr_build,config.mk,work folder,netlist)
PNR_CORES ?= 2
ROUTER := $(shell command -v laypnr 2>/dev/null)
pnr_build = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) WORK_HOME=$(2) \
	OPENROAD_EXE=$(ROUTER) SYNTH_NETLIST_FILES=$(3) NUM_CORES=$(PNR_CORES)

tools_comma := ,
tools_empty :=
tools_space := $(tools_empty) $(tools_empty)

# Equivalence (eqcheck) of a netlist against the RTL. The checker refuses
# inputs in its working folder, so they sit one folder below it.
# $(call equiv_build,top,file list,top parameters,netlist,stages folder,work folder,liberty files)
# EQUIV_SECONDS is the checker's wall-clock budget, which a whole agent may need raised.
EQUIV_SECONDS ?= 1200
equiv_build = rm -rf $(6) && mkdir -p $(6)/in && \
	gatesyn ref --top $(1) $(addprefix -G ,$(3)) $(addprefix --lib ,$(7)) \
	--findings $(6)/in/ref.findings -o $(6)/in/ref.v -f $(2) && \
	touch $(6)/in/ref.v.boxes && \
	cp $(4) $(6)/in/net.v && cp -r $(5) $(6)/in/stages && \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: ['$(subst $(tools_space),'$(tools_comma) ',$(strip $(7)))']"; \
	  echo "hints: ['in/stages']"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "budget_wall_s: $(EQUIV_SECONDS)"; } > $(6)/job.yaml && \
	cd $(6) && eqcheck --config job.yaml
