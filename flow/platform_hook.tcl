# OpenROAD hook (PLATFORM_TCL, run by every flow stage before it reads the
# design): the platform's own script, then timing through asynchronous set and
# clear arcs, which OpenSTA leaves untimed by default, so that repair and the
# flow's reports see the paths that a reset pin starts through a flop's Q.
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
set ::sta_preset_clear_arcs_enabled 1
