# Static timing of a block's netlist at each corner of VOX_CORNERS (one
# session, as the flow reads them): worst setup and hold slack per clock group
# for every clock the SDC defines, and the ports no timed path reaches. Routed
# (VOX_SPEF set): extracted parasitics, propagated clocks; else ideal clocks.
# Paths through asynchronous set and clear arcs are timed, and for each input
# of VOX_ASYNC_INPUTS (optional) its own worst setup and hold slack and the
# number of data endpoints (not set or clear pins) its timed paths reach.
# Env: VOX_DESIGN, VOX_NETLIST, VOX_SDC, VOX_LIBS_<corner>. A TIMING line a figure.
set corners $::env(VOX_CORNERS)
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(VOX_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(VOX_NETLIST)
link_design $::env(VOX_DESIGN)
# OpenSTA's default (0) leaves every path through a flop's asynchronous set or
# clear arc untimed: neither timed nor reported as unconstrained.
set sta_preset_clear_arcs_enabled 1
read_sdc $::env(VOX_SDC)
set routed [expr {[info exists ::env(VOX_SPEF)] && $::env(VOX_SPEF) ne ""}]
if {$routed} {
  read_spef $::env(VOX_SPEF)
  set_propagated_clock [all_clocks]
}

# check_setup returns 1 only when every endpoint is constrained and no clock,
# loop or generated-clock problem is found; it prints what it finds.
set setup_ok [check_setup -verbose]

# A port that a timed path reaches is constrained. One that only an
# unconstrained path reaches has no delay of its own (or none that meets a
# clock): a failure. One that no path reaches at all is tied off or unused
# (constant_ports), which the netlist simulations check functionally.
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_name $source]
  }
}
set unconstrained {}
set constant {}
set port_count 0
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_name $port]
  if {[lsearch -exact $clock_ports $name] >= 0} {
    continue
  }
  incr port_count
  if {[get_property $port direction] eq "input"} {
    set ends [list -from $port]
  } else {
    set ends [list -to $port]
  }
  if {[llength [find_timing_paths {*}$ends -path_delay min_max]] > 0} {
    continue
  }
  if {[llength [find_timing_paths {*}$ends -path_delay max -unconstrained]] > 0} {
    lappend unconstrained $name
  } else {
    lappend constant $name
  }
}
foreach var {unconstrained constant} {
  if {[llength [set $var]] == 0} {
    set $var none
  }
}

if {$routed} {
  # Every net must carry extracted parasitics, except the outputs of the
  # clock tree's dummy load cells (clkload*), which drive nothing.
  with_output_to_variable annotation {
    report_parasitic_annotation -report_unannotated
  }
  set unannotated 0
  set in_list 0
  foreach line [split $annotation "\n"] {
    if {[regexp {^Found (\d+) unannotated drivers} $line]} {
      set in_list 1
    } elseif {[regexp {^Found \d+ partially unannotated drivers} $line]} {
      set in_list 0
    } elseif {$in_list && [regexp {^\s*(\S+)$} $line -> driver]} {
      if {![string match clkload*/* $driver]} {
        incr unannotated
      }
    }
  }
  if {![regexp {Found \d+ unannotated drivers} $annotation]} {
    set unannotated unparsed
  }
}

# Same-clock groups get setup and hold; crossings between clocks carry a max
# delay and no hold check (set_false_path -hold in the SDC), so only setup.
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
set clocks [lsort $clocks]
set groups {}
foreach from $clocks {
  foreach to $clocks {
    if {$from eq $to} {
      lappend groups $from $from $to {setup max hold min}
    } else {
      lappend groups ${from}_to_$to $from $to {setup max}
    }
  }
}

foreach corner $corners {
  puts "TIMING corner=$corner constraints_complete=$setup_ok"
  foreach clock [all_clocks] {
    puts [format "TIMING corner=%s clock=%s period_ps=%.1f" $corner [get_name $clock] \
      [get_property $clock period]]
  }
  puts "TIMING corner=$corner ports=$port_count unconstrained_ports=[join $unconstrained ,]\
    constant_ports=[join $constant ,]"
  if {$routed} {
    puts "TIMING corner=$corner unannotated_drivers=$unannotated"
  }
  puts "TIMING corner=$corner groups=[expr {[llength $groups] / 4}] clocks=[join $clocks ,]"
  foreach {name from to checks} $groups {
    foreach {kind delay} $checks {
      # One path per path group comes back (the clock's own group and the
      # asynchronous recovery/removal group): the figure is the worst.
      set paths [find_timing_paths -corner $corner -path_delay $delay \
        -from [get_clocks $from] -to [get_clocks $to] -group_path_count 1]
      if {[llength $paths] == 0} {
        puts "TIMING corner=$corner group=$name check=$kind slack=none"
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      foreach path $paths {
        set slack [expr {min($slack, [get_property $path slack])}]
      }
      puts [format "TIMING corner=%s group=%s check=%s slack_ps=%.1f" $corner $name $kind $slack]
    }
  }
  set async_inputs {}
  if {[info exists ::env(VOX_ASYNC_INPUTS)]} {
    set async_inputs $::env(VOX_ASYNC_INPUTS)
  }
  foreach input $async_inputs {
    foreach {kind delay} {setup max hold min} {
      set paths [find_timing_paths -corner $corner -path_delay $delay -from [get_ports $input] \
        -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint]
      if {[llength $paths] == 0} {
        puts "TIMING corner=$corner group=from_$input check=$kind slack=none"
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      set data_ends 0
      foreach path $paths {
        set slack [expr {min($slack, [get_property $path slack])}]
        if {![regexp {/(RESETN|SETN)$} [get_full_name [get_property $path endpoint]]]} {
          incr data_ends
        }
      }
      puts [format "TIMING corner=%s group=from_%s check=%s slack_ps=%.1f data_endpoints=%d" \
        $corner $input $kind $slack $data_ends]
    }
  }
}
exit
