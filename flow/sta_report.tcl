# Static timing of the synthesized netlist at one corner: worst setup and hold
# slack per clock group, ideal clocks (the netlist is not placed). Env:
# VOX_NETLIST, VOX_SDC, VOX_LIBS, VOX_CORNER. Prints one TIMING line a figure.
foreach lib $::env(VOX_LIBS) {
  read_liberty $lib
}
read_verilog $::env(VOX_NETLIST)
link_design vox_scan
read_sdc $::env(VOX_SDC)

set corner $::env(VOX_CORNER)
# check_setup returns 1 only when every endpoint is constrained and no clock,
# loop or generated-clock problem is found; it prints what it finds.
set setup_ok [check_setup -verbose]
puts "TIMING corner=$corner constraints_complete=$setup_ok"

# Same-clock groups get setup and hold; the crossings carry a max delay and
# no hold check (set_false_path -hold in the SDC), so only setup.
set groups {
  clk_sys clk_sys clk_sys {setup max hold min}
  tck tck tck {setup max hold min}
  tck_to_clk_sys tck clk_sys {setup max}
  clk_sys_to_tck clk_sys tck {setup max}
}
foreach {name from to checks} $groups {
  foreach {kind delay} $checks {
    set paths [find_timing_paths -path_delay $delay -from [get_clocks $from] \
      -to [get_clocks $to] -group_path_count 1]
    if {[llength $paths] == 0} {
      puts "TIMING corner=$corner group=$name check=$kind slack=none"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "TIMING corner=%s group=%s check=%s slack_ps=%.1f" $corner $name $kind $slack]
  }
}
exit
