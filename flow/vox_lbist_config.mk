# OpenROAD flow settings for vox_lbist on ASAP7 (slow and fast corners).
export PLATFORM = asap7
export DESIGN_NAME = vox_lbist
export DESIGN_NICKNAME = vox_lbist

export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(filter-out +incdir+%,$(shell cat $(PROJECT_ROOT)/rtl/vox_lbist.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl
export SDC_FILE = $(PROJECT_ROOT)/constraints/vox_lbist.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
# Synchronizers stay intact, as for vox_scan: no retiming anywhere, and
# vox_sync_bit keeps its hierarchy through synthesis. The clock switch keeps
# its own, so that its enable gates and falling-edge flops are never merged
# with other logic or restructured into a gate that can glitch, and so that
# the SDC can name its clock pins.
export SYNTH_RETIME_MODULES =
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/flow/keep_hierarchy_synth.tcl
export VOX_SYNC_MODULES = vox_sync_bit
export VOX_KEEP_MODULES = $(VOX_SYNC_MODULES) vox_clk_mux
export POST_SYNTH_TCL = $(PROJECT_ROOT)/flow/keep_sync_place.tcl
# Every stage times the asynchronous set and clear arcs (flow/platform_hook.tcl,
# which also runs the platform's own PLATFORM_TCL), as the sign-off STA does;
# override, since the platform's config sets PLATFORM_TCL after this file.
override export PLATFORM_TCL = $(PROJECT_ROOT)/flow/platform_hook.tcl

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair aims at 20 ps of slack, not 0, as for vox_scan: routed
# parasitics take a few ps more from the shortest paths, and the sign-off
# check is on the routed figures.
export HOLD_SLACK_MARGIN = 20

# The requirements' clock period in ps; `make pnr` fails unless the SDC, as
# the sign-off STA reads it, sets exactly this.
export VOX_CLOCK_PERIODS = clk_sys=2500

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
