# OpenROAD flow settings for vox_scan on ASAP7 (slow and fast corners).
export PLATFORM = asap7
export DESIGN_NAME = vox_scan
export DESIGN_NICKNAME = vox_scan

export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(filter-out +incdir+%,$(shell cat $(PROJECT_ROOT)/rtl/vox_scan.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl
export SDC_FILE = $(PROJECT_ROOT)/constraints/vox_scan.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Synchronizer flops stay intact: no retiming anywhere (the flow retimes only
# the modules listed here), and the synchronizer wrappers (VOX_SYNC_MODULES)
# keep their hierarchy through synthesis (no merging of twin chains, no
# optimization across the boundary). Nothing in a chain is dont_touch, so hold
# repair can buffer a stage-to-stage net (flow/keep_sync_place.tcl says why);
# `make pnr-vox_scan` checks that every elaborated chain flop is a flop in the
# routed netlist fed by its previous stage through buffers or inverters only.
export SYNTH_RETIME_MODULES =
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/flow/keep_hierarchy_synth.tcl
export VOX_SYNC_MODULES = vox_sync_bit vox_reset_sync
export VOX_KEEP_MODULES = $(VOX_SYNC_MODULES)
export POST_SYNTH_TCL = $(PROJECT_ROOT)/flow/keep_sync_place.tcl
# Every stage times the asynchronous set and clear arcs (flow/platform_hook.tcl,
# which also runs the platform's own PLATFORM_TCL), as the sign-off STA does;
# override, since the platform's config sets PLATFORM_TCL after this file.
override export PLATFORM_TCL = $(PROJECT_ROOT)/flow/platform_hook.tcl

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair (after CTS and after global route) aims at 25 ps of slack, so
# that the routed hold slack keeps 20 ps at BC: detailed-route parasitics
# took about 2 ps from the shortest paths repaired on global-route
# parasitics (a TAP shift stage, a flop's own Q-to-D toggle; measured by
# `make pnr-vox_scan`), and the sign-off check is on the routed figures.
export HOLD_SLACK_MARGIN = 25
# Hold repair at the ports (inputs -min 0) needs more buffers than the
# flow's default cap of 20 % of the instances (flow/hold_repair.tcl).
export PRE_CTS_TCL = $(PROJECT_ROOT)/flow/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/flow/hold_repair.tcl

# The requirements' clock periods in ps; `make pnr` fails unless the SDC, as
# the sign-off STA reads it, sets exactly these.
export VOX_CLOCK_PERIODS = clk_sys=2500 tck=20000
# trst_n's paths through the TAP's asynchronous set and clear arcs (into the
# event FIFO, to tdo, tdo_oe and the pins) are reported and checked on their
# own: flow/sta_report.tcl, flow/pnr_report.py.
export VOX_ASYNC_INPUTS = trst_n

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
