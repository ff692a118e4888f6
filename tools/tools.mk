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
sim_cocotb = env COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(1) COCOTB_RANDOM_SEED=$(3) \
	COCOTB_RESULTS_FILE=$(6) PYGPI_PYTHON_BIN=$(PYTHON_BIN) \
	GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)' PYTHONPATH=$(5) \
	$(SIMULATOR) sim --top $(1) --timescale 1ns/1ps -vpi $(COCOTB_VPI) \
	--seed $(3) --two-state=random:$(3) --two-state-module $(1) \
	--threads 1 --build-threads 2 $(2)

# Synthesis lint (elab): no latch, combinational loop, undriven or multiply
# driven net. Macro models are trusted and kept as black boxes.
# $(call elab_build,top,file list)
elab_build = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_NAMES)) -f $(2)
