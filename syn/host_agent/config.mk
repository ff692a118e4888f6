# Host agent layout at reduced size (64 KB client cache, smaller tables)
include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME = rk_host_agent
export DESIGN_NICKNAME = rk_host_agent
export VERILOG_FILES := $(addprefix $(RK_ROOT)/,$(filter-out +incdir+%,$(shell cat $(RK_ROOT)/rtl/host_agent.f)))
export VERILOG_TOP_PARAMS = CACHE_BYTES 65536 CLIENT_MSHRS 64 WRITEBACK_ENTRIES 16

# Wider channels than the units' 2 um between the rows of register files,
# whose signal pins all sit on one edge
export MACRO_PLACE_HALO = 6 6

# Hold repair aims 15 ps above zero, to leave room for the detailed router's
# wires to the register-file pins, which come out longer than global routing
# estimated. The repair after detailed routing mends what is left.
export HOLD_SLACK_MARGIN = 15

# Buffers are sized for 20 % below the slew limit, because the hold buffers'
# wires gave 54 slews over it with no margin
export SLEW_MARGIN = 20

# Hold is repaired again on the extracted wires after detailed routing,
# because the routed wires cost paths into register-file and RAM pins some
# hold at BC against the global routes that the earlier repairs timed. The
# margin is small, since these are the wires that the final report times.
export POST_DETAIL_ROUTE_TCL = $(RK_ROOT)/tools/routed_repair.tcl
export ROUTED_HOLD_MARGIN = 5

# Corner report with the hold buffers counted by the pins they lead to
export POST_FINAL_REPORT_TCL = $(RK_ROOT)/syn/agent_report.tcl
