# Layout of one unit of either agent, named by RK_UNIT, with the file list of
# a build that holds it (RK_UNIT_LIST) and its top parameters (RK_UNIT_PARAMS)
include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

RK_UNIT ?= rk_link
RK_UNIT_LIST ?= host_agent

export DESIGN_NAME = $(RK_UNIT)
export DESIGN_NICKNAME = $(RK_UNIT)
export VERILOG_FILES := $(addprefix $(RK_ROOT)/,$(filter-out +incdir+%,$(shell cat $(RK_ROOT)/rtl/$(RK_UNIT_LIST).f)))
export VERILOG_TOP_PARAMS = $(RK_UNIT_PARAMS)

# A unit with many ports for its cells (RK_UNIT_UTILIZATION in percent) gets
# a larger die, so its pins fit around the edge
ifneq ($(RK_UNIT_UTILIZATION),)
export CORE_UTILIZATION = $(RK_UNIT_UTILIZATION)
endif

# Hold is repaired to a margin (RK_UNIT_HOLD_MARGIN in ps) in a unit whose
# write pins of RAM macros missed hold at BC by a few picoseconds once the
# routed wires replaced the estimates of global routing
ifneq ($(RK_UNIT_HOLD_MARGIN),)
export HOLD_SLACK_MARGIN = $(RK_UNIT_HOLD_MARGIN)
endif
ifneq ($(RK_UNIT_ROUTED_REPAIR),)
export POST_DETAIL_ROUTE_TCL = $(RK_ROOT)/tools/routed_repair.tcl
export ROUTED_HOLD_MARGIN = 5
endif
