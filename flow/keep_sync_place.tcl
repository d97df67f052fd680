# OpenROAD hook (POST_SYNTH_TCL): finds the synchronizer chain flops by the
# wrappers' register names and fails if there are none. Neither the flops nor
# the nets between them are made dont_touch: a dont_touch instance cannot have
# a pin reconnected (clock-tree synthesis connects its clock, hold repair
# buffers its D), and a dont_touch net cannot take the hold buffer that the
# shortest stage-to-stage paths need at BC. The chains stay intact by
# synthesis (kept hierarchy, no retiming), and pnr_report.py checks that every
# elaborated chain flop is a flop in the routed netlist fed by its previous
# stage through buffers and inverters only.
set block [ord::get_db_block]
set chain_flops 0
set chains {}
foreach inst [$block getInsts] {
  # ODB escapes the brackets of instance names.
  if {[regexp {^(.*)/(sync_chain_reg|rst_chain_reg)\\?\[[0-9]+\\?\]} [$inst getName] -> prefix]} {
    incr chain_flops
    dict set chains $prefix 1
  }
}
if {$chain_flops == 0} {
  error "keep_sync_place: no synchronizer flops found"
}
puts "keep_sync_place: $chain_flops synchronizer flops in [dict size $chains] chains (not dont_touch)"
