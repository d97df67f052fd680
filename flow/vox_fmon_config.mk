# OpenROAD flow settings for vox_fmon on ASAP7 (slow and fast corners).
export PLATFORM = asap7
export DESIGN_NAME = vox_fmon
export DESIGN_NICKNAME = vox_fmon

export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(filter-out +incdir+%,$(shell cat $(PROJECT_ROOT)/rtl/vox_fmon.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl
export SDC_FILE = $(PROJECT_ROOT)/constraints/vox_fmon.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Synchronizer flops stay intact, as for vox_scan: no retiming anywhere, and
# vox_sync_bit and vox_reset_sync (inside the bundle handshakes and the
# record FIFO too) keep their hierarchy through synthesis; nothing in a chain
# is dont_touch, so hold repair can buffer a stage-to-stage net. The limit
# comparators keep theirs, so that the self-test exercises the gates that
# judge.
export SYNTH_RETIME_MODULES =
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/flow/keep_hierarchy_synth.tcl
export VOX_SYNC_MODULES = vox_sync_bit vox_reset_sync
export VOX_KEEP_MODULES = $(VOX_SYNC_MODULES) vox_fmon_limit_compare
export POST_SYNTH_TCL = $(PROJECT_ROOT)/flow/keep_sync_place.tcl
# Every stage times the asynchronous set and clear arcs (flow/platform_hook.tcl,
# which also runs the platform's own PLATFORM_TCL), as the sign-off STA does;
# override, since the platform's config sets PLATFORM_TCL after this file.
override export PLATFORM_TCL = $(PROJECT_ROOT)/flow/platform_hook.tcl

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair aims at 25 ps of slack, as for vox_scan, so that the routed
# hold slack keeps 20 ps at BC (detailed-route parasitics take a few ps from
# the shortest paths); the sign-off check is on the routed figures.
export HOLD_SLACK_MARGIN = 25

# The clock periods in ps (clk_sys from the requirements, clk_ref from the
# block's architecture); `make pnr` fails unless the SDC, as the sign-off
# STA reads it, sets exactly these.
export VOX_CLOCK_PERIODS = clk_sys=2500 clk_ref=10000

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
