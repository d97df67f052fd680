# OpenROAD hook (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL): the flow's repair_timing
# stops at 20 % of the instance count in new buffers. With inputs that may
# change at the clock edge (-min 0) and the clock tree's insertion delay, every
# port-to-flop path needs its own hold delay, more than that cap allows in a
# block of a few thousand cells; the cap rises to 50 %, the repair is the same.
if {[llength [info procs vox_flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper vox_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    vox_flow_repair_timing_helper {*}$args -max_buffer_percent 50
  }
}
