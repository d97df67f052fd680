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
# the modules listed here), vox_sync_bit and vox_reset_sync keep their
# hierarchy through synthesis (no merging of twin chains, no optimization
# across the boundary), and after synthesis the nets inside each chain are
# dont_touch for placement, CTS and repair. `make pnr` checks that every
# elaborated chain flop reaches the routed netlist.
export SYNTH_RETIME_MODULES =
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/flow/keep_hierarchy_synth.tcl
export VOX_KEEP_MODULES = vox_sync_bit vox_reset_sync
export POST_SYNTH_TCL = $(PROJECT_ROOT)/flow/keep_sync_place.tcl

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair (after CTS and after global route) aims at 20 ps of slack, not
# 0: routed parasitics take a few ps more from the shortest paths (a flop's
# own Q-to-D toggle at BC), and the sign-off check is on the routed figures.
export HOLD_SLACK_MARGIN = 20

# The requirements' clock periods in ps; `make pnr` fails unless the SDC, as
# the sign-off STA reads it, sets exactly these.
export VOX_CLOCK_PERIODS = clk_sys=2500 tck=20000

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
