# OpenROAD flow settings for vox_xchk on ASAP7 (slow and fast corners).
export PLATFORM = asap7
export DESIGN_NAME = vox_xchk
export DESIGN_NICKNAME = vox_xchk

export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(filter-out +incdir+%,$(shell cat $(PROJECT_ROOT)/rtl/vox_xchk.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl
export SDC_FILE = $(PROJECT_ROOT)/constraints/vox_xchk.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
# The block has no synchronizer (`make pnr-vox_xchk` checks that none is
# elaborated or routed) and nothing to retime.
export SYNTH_RETIME_MODULES =
export VOX_SYNC_MODULES =
# The per-pin comparators keep their hierarchy, so that the self-test
# exercises the XORs that judge (the injection cannot be folded into them).
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/flow/keep_hierarchy_synth.tcl
export VOX_KEEP_MODULES = vox_xchk_pin_compare
# Every stage times the asynchronous set and clear arcs (flow/platform_hook.tcl,
# which also runs the platform's own PLATFORM_TCL), as the sign-off STA does;
# override, since the platform's config sets PLATFORM_TCL after this file.
override export PLATFORM_TCL = $(PROJECT_ROOT)/flow/platform_hook.tcl

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair (after CTS and after global route) aims at 25 ps of slack, as
# for vox_scan, so that the routed hold slack keeps 20 ps at BC (aiming at
# 20 ps left it just below 20 ps in `make pnr-vox_xchk`); the sign-off check
# is on the routed figures.
export HOLD_SLACK_MARGIN = 25
# Hold repair at the ports (inputs -min 0) needs more buffers than the
# flow's default cap of 20 % of the instances (flow/hold_repair.tcl).
export PRE_CTS_TCL = $(PROJECT_ROOT)/flow/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/flow/hold_repair.tcl

# The requirements' clock period in ps; `make pnr` fails unless the SDC, as
# the sign-off STA reads it, sets exactly this.
export VOX_CLOCK_PERIODS = clk_sys=2500

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
