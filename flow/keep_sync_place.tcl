# OpenROAD hook (POST_SYNTH_TCL): the nets inside each synchronizer chain (all
# pins inside one wrapper instance) are dont_touch, so that placement and
# repair never buffer or split a stage-to-stage net and the resolution time
# stays a full period. Flops may still be resized; the flow never merges or
# duplicates flops. Chains are found by the wrappers' register names.
set block [ord::get_db_block]
set chain_flops 0
set prefixes {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  # ODB escapes the brackets of instance names.
  if {[regexp {^(.*)/(sync_chain_reg|rst_chain_reg)\\?\[[0-9]+\\?\]} $name -> prefix]} {
    incr chain_flops
    dict set prefixes $prefix 1
  }
}
if {$chain_flops == 0} {
  error "keep_sync_place: no synchronizer flops found"
}
set internal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getBTerms]] > 0} {
    continue
  }
  set iterms [$net getITerms]
  if {[llength $iterms] < 2} {
    continue
  }
  set owner ""
  foreach iterm $iterms {
    set inst_name [[$iterm getInst] getName]
    set prefix [string range $inst_name 0 [expr {[string last / $inst_name] - 1}]]
    if {![dict exists $prefixes $prefix] || ($owner ne "" && $owner ne $prefix)} {
      set owner ""
      break
    }
    set owner $prefix
  }
  if {$owner ne ""} {
    $net setDoNotTouch 1
    incr internal_nets
  }
}
puts "keep_sync_place: $chain_flops synchronizer flops in [dict size $prefixes] chains,\
  $internal_nets chain-internal nets dont_touch"
