# Host agent layout at reduced size (64 KB client cache, smaller tables)
include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME = rk_host_agent
export DESIGN_NICKNAME = rk_host_agent
export VERILOG_FILES := $(addprefix $(RK_ROOT)/,$(filter-out +incdir+%,$(shell cat $(RK_ROOT)/rtl/host_agent.f)))
export VERILOG_TOP_PARAMS = CACHE_BYTES 65536 CLIENT_MSHRS 64 WRITEBACK_ENTRIES 16

# Wider channels than the units' 2 um between the rows of register files,
# whose signal pins all sit on one edge
export MACRO_PLACE_HALO = 6 6

# Hold repair aims 40 ps above zero and slew repair 20 % below the limit,
# because the detailed router's wires to the register-file pins came out
# longer than global routing estimated. With 15 ps and no slew margin the
# host agent ended 13.7 ps short of hold at BC on 12 paths into those pins,
# with 54 buffers over the slew limit.
export HOLD_SLACK_MARGIN = 40
export SLEW_MARGIN = 20
