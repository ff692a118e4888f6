# ASAP7 settings shared by the layouts of both agents

export PLATFORM = asap7
RK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_INCLUDE_DIRS = $(RK_ROOT)/rtl/include
export SDC_FILE = $(RK_ROOT)/syn/rk_agent.sdc

# Macro shapes that the RAM wrappers may pick
RK_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
	fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 \
	fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(RK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Reports
export POST_FINAL_REPORT_TCL = $(RK_ROOT)/syn/corner_report.tcl
